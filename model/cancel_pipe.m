-- CONFIGURATION
const
  NOPS: 5;                 -- L0 L1 C G K in program order
  EXT: 5;                  -- registers written outside the model, always ready
  EXT2: 6;
  NOSRC: 7;
  NONE: 5;                 -- no op, free slot
  TRACK: 1;                -- tracker slots
  SHMAX: 255;              -- slot bits 0 to 3, read-epoch bits 4 to 7
  EPOCH0: 16;
  EPOCHS: 240;
  ADVMAX: 1;               -- misses or forwarding replays per load
  FLIPS: 1;                -- single-bit register errors per run
  DMAX: 2;                 -- micro-ops entering DS2 per cycle
  WATCHDOG: 16;            -- cycles with nothing in flight
  LATE: 5;                 -- corrected EX, cycles after the EX that found the error
  AGEMAX: 7;

type
  op_t: 0..NOPS-1;
  reg_t: 0..EXT2;
  part_t: 0..3;            -- ALU0 ALU1 AGU0 AGU1
  phase_t: enum { PRE, ENTRY, OWNED, DONE, KILLED };
  pos_t: enum { IDLE, RR, RC, EX, R1, R2, AG, A1, A2, A3, A4, A5, F1, F2, F3, F4 };
  outcome_t: enum { HIT, MISS, FWD };
  read_t: enum { RGOOD, RBAD, RFLIP };
  fill_t: enum { FNONE, FWAIT, FVALID };

  source_t: record
    rdy: boolean;
    sh: 0..SHMAX;
    fix: boolean;          -- reissue on the corrected path
  end;

  record_t: record
    pos: pos_t;
    sh: 0..SHMAX;
    val: boolean;          -- result or address built from final operands
    rd: array [0..1] of read_t;
    err: 0..3;             -- sources whose check bits failed in EX
    slot: 0..TRACK-1;
    oc: outcome_t;
    fix: boolean;          -- on the corrected path
    late: boolean;         -- killed in its select cycle, dropped in RR
  end;

  bus_t: record
    v: boolean;
    tag: op_t;
    sh: 0..SHMAX;
  end;

  regstat_t: record
    rdy: boolean;
    sh: 0..SHMAX;
  end;

-- STATE
var
  src: array [op_t] of array [0..1] of 0..NOSRC;
  part: array [op_t] of part_t;

  phase: array [op_t] of phase_t;
  issued: array [op_t] of boolean;
  ent: array [op_t] of array [0..1] of source_t;
  rec: array [op_t] of record_t;
  fill: array [op_t] of fill_t;
  fport: array [0..1] of 0..1;           -- load port the LSU offers the notice on
  adv: array [op_t] of 0..ADVMAX;

  bus: array [0..3] of bus_t;            -- ALU0 ALU1 LD0 LD1
  rs: array [op_t] of regstat_t;
  rfok: array [op_t] of boolean;         -- array holds the final value
  flip: array [reg_t] of boolean;        -- no scrub, kept to the end of the run
  flips: 0..FLIPS;

  slot: array [0..TRACK-1] of 0..NONE;
  selh: array [0..2] of 0..2;            -- loads charged one, two, three cycles ago
  fixload: 0..2;                         -- corrected loads selected last cycle
  resv: 0..2;                            -- loads squashed in A+1 last cycle, charged once more
  due: array [0..1] of boolean;          -- load reverted in A+1 last cycle, may pass the budget
  chain: array [0..1] of array [0..3] of boolean;  -- step k: a selected load in A+1 in 3 - k cycles
  nwait: array [0..1] of 0..4;           -- cycles the offered notice was refused
  noticeage: array [0..1] of 0..2;       -- per port, refusals of the current notice
  outside: array [0..1] of boolean;      -- notice of a load outside the model offered
  outsidewait: 0..4;
  outsideleft: boolean;
  epochhit: array [0..1] of boolean;     -- load hit by a read-epoch cancel since its grant
  keep: array [0..1] of boolean;         -- budget charge kept over an epoch revert
  fresh: array [0..1] of boolean;        -- returned by a read-epoch cancel, within five cycles
  freshage: array [0..1] of 0..4;
  keeps: 0..2;                           -- kept charges of last cycle
  swap: boolean;
  eperr: boolean;

  fixonly: array [part_t] of boolean;    -- last grant took the corrected path
  fixage: array [op_t] of 0..AGEMAX;     -- cycles since the EX that found the error

  ndisp: 0..NOPS;
  idle: 0..WATCHDOG;
  killpt: 0..NOPS;
  flushed: boolean;

-- HELPERS
function isload(o: op_t): boolean;
begin
  return o < 2;
end;

function port(o: op_t): 0..1;
begin
  return part[o] - 2;
end;

function slotbit(s: 0..3): 0..SHMAX;
begin
  return 1 << s;
end;

-- Epochs are named by age, 0 for this cycle's select up to 3 for the select
-- resolved in this cycle, so no cycle count is kept.
function epochbit(age: 0..3): 0..SHMAX;
begin
  return EPOCH0 << age;
end;

function older(x: 0..SHMAX): 0..SHMAX;
begin
  return (x & (EPOCH0 - 1)) | ((x << 1) & (SHMAX - 2 * EPOCH0 + 1)) | ((x >> 3) & EPOCH0);
end;

function meets(a: 0..SHMAX; b: 0..SHMAX): boolean;
begin
  return (a & b) != 0;
end;

function strip(a: 0..SHMAX; b: 0..SHMAX): 0..SHMAX;
begin
  return a & (SHMAX - b);
end;

function nsrc(o: op_t): 1..2;
begin
  if isload(o) then return 1; else return 2; endif;
end;

function producer(o: op_t; s: 0..1): boolean;
begin
  return src[o][s] < NOPS;
end;

-- A killed grant's launch stays on the bus for the compares of K + 1.
function deadbus(q: op_t): boolean;
begin
  return exists i: 0..3 do bus[i].v & bus[i].tag = q & phase[q] = KILLED endexists;
end;

function entryshadow(o: op_t): 0..SHMAX;
var x: 0..SHMAX;
begin
  x := 0;
  for s := 0 to nsrc(o) - 1 do
    if ent[o][s].rdy then x := x | ent[o][s].sh; endif;
  endfor;
  return x;
end;

function finished(): boolean;
begin
  for o: op_t do
    if phase[o] != DONE & phase[o] != KILLED then return false; endif;
  endfor;
  return true;
end;

function outcomes_known(): boolean;
begin
  for o: op_t do
    if rec[o].pos = A4 then
      if isundefined(rec[o].oc) then return false; endif;
    endif;
  endfor;
  return true;
end;

-- Value seen by an operand in EX: R1, then R2, then what RR read from the array.
function operand(o: op_t; s: 0..1; rdval: read_t): boolean;
var p: op_t;
begin
  if producer(o, s) then
    p := src[o][s];
    switch rec[p].pos
      case R1, F3: return rec[p].val;
      case A4: return rec[p].val & rec[p].oc = HIT;
      case R2, A5, F4: return rec[p].val;
      else
    endswitch;
  endif;
  return rdval = RGOOD;
end;

function bypassed(o: op_t; s: 0..1): boolean;
begin
  if producer(o, s) then
    switch rec[src[o][s]].pos
      case R1, F3, A4, R2, A5, F4: return true;
      else
    endswitch;
  endif;
  return false;
end;

function arrayread(r: 0..NOSRC): read_t;
begin
  if r = NOSRC then return RGOOD; endif;
  if flip[r] then return RFLIP; endif;
  if r >= EXT then return RGOOD; endif;
  if rfok[r] then return RGOOD; else return RBAD; endif;
end;

-- Sources whose word came from the register file with a flipped bit.
function singlebit(o: op_t): 0..3;
var x: 0..3;
begin
  x := 0;
  for s := 0 to nsrc(o) - 1 do
    if !bypassed(o, s) & rec[o].rd[s] = RFLIP then x := x | (1 << s); endif;
  endfor;
  return x;
end;

-- RC passes every register-file word through the correction.
function corrected(x: read_t): read_t;
begin
  if x = RFLIP then return RGOOD; endif;
  return x;
end;

function freshport(q: 0..1): boolean;
begin
  return exists f: 0..1 do fresh[f] & port(f) = q endexists;
end;

-- A port whose partition alone holds a fresh load gets the threshold of one.
function threshold(o: op_t): 1..2;
begin
  if freshport(port(o)) != freshport(1 - port(o)) then
    if freshport(port(o)) then return 1; else return 2; endif;
  endif;
  if (port(o) = 0) = swap then return 2; else return 1; endif;
end;

function fixentry(o: op_t): boolean;
begin
  if ent[o][0].fix then return true; endif;
  if nsrc(o) = 2 then return ent[o][1].fix; endif;
  return false;
end;

-- Only loads carry the epoch flag here.
function urgententry(o: op_t): boolean;
begin
  if fixentry(o) then return true; endif;
  if isload(o) then return epochhit[o]; endif;
  return false;
end;

procedure copystatus(var x: source_t; y: regstat_t);
begin
  x.rdy := y.rdy;
  if y.rdy then x.sh := y.sh; else undefine x.sh; endif;
end;

procedure clearentry(o: op_t);
begin
  undefine issued[o];
  undefine ent[o];
  if isload(o) then
    epochhit[o] := false;
    keep[o] := false;
    fresh[o] := false;
    freshage[o] := 0;
  endif;
end;

procedure droprec(o: op_t);
begin
  undefine rec[o];
  rec[o].pos := IDLE;
end;

-- A corrected op squashed for another reason is no longer held to the
-- five-cycle figure.
procedure squash(o: op_t);
begin
  droprec(o);
  undefine fixage[o];
end;

procedure clearloadport();
begin
  resv := 0;
  keeps := 0;
  for q := 0 to 1 do
    due[q] := false;
    noticeage[q] := 0;
    outside[q] := false;
    for k := 0 to 3 do chain[q][k] := false; endfor;
  endfor;
  outsidewait := 0;
end;

-- A run that is over has no successor but "finished", so what it leaves in
-- the pipeline and the replay unit is reset to keep such states few.
procedure settle();
begin
  for o: op_t do
    droprec(o);
    undefine fixage[o];
    rfok[o] := phase[o] = DONE;
    adv[o] := 0;
  endfor;
  for r: reg_t do flip[r] := false; endfor;
  flips := 0;
  for i := 0 to 3 do
    undefine bus[i];
    bus[i].v := false;
    fixonly[i] := false;
  endfor;
  for i := 0 to 2 do selh[i] := 0; endfor;
  fixload := 0;
  clearloadport();
  swap := false;
  eperr := false;
  outsideleft := false;
  idle := 0;
  killpt := NONE;
end;

-- Every epoch bit held ages by one cycle. The bit resolved in this cycle
-- comes back as age 0, where the shadow invariant finds it if anything kept it.
procedure age();
begin
  for o: op_t do
    if phase[o] = ENTRY then
      for s := 0 to nsrc(o) - 1 do
        if ent[o][s].rdy then ent[o][s].sh := older(ent[o][s].sh); endif;
      endfor;
    endif;
    if rs[o].rdy then rs[o].sh := older(rs[o].sh); endif;
    if rec[o].pos != IDLE then
      if !isundefined(rec[o].sh) then rec[o].sh := older(rec[o].sh); endif;
    endif;
  endfor;
  for i := 0 to 3 do
    if bus[i].v then bus[i].sh := older(bus[i].sh); endif;
  endfor;
end;

-- State that can no longer be read is set to one value, so that states which
-- differ only there are stored once. This removes no behaviour.
procedure fold();
begin
  if forall o: 0..1 do phase[o] != PRE & phase[o] != ENTRY endforall then
    for i := 0 to 2 do selh[i] := 0; endfor;
    fixload := 0;
    swap := false;
    resv := 0;
    keeps := 0;
    for q := 0 to 1 do due[q] := false; endfor;
  endif;
  if forall o: 0..1 do phase[o] != PRE & phase[o] != ENTRY & fill[o] = FNONE endforall
     & !outside[0] & !outside[1] then
    for q := 0 to 1 do
      for k := 0 to 3 do chain[q][k] := false; endfor;
    endfor;
  endif;
  for r: reg_t do
    if !exists o: op_t do
         (phase[o] = PRE | phase[o] = ENTRY) & (src[o][0] = r | (!isload(o) & src[o][1] = r))
       endexists then
      flip[r] := false;
    endif;
  endfor;
end;

-- ONE CLOCK CYCLE
procedure clock(d: 0..DMAX; ev: 0..5);
var
  cancel: 0..SHMAX;
  confirm: 0..SHMAX;
  kill: array [op_t] of boolean;
  orec: array [op_t] of record_t;
  oslot: array [0..TRACK-1] of 0..NONE;
  obus: array [0..3] of bus_t;
  ors: array [op_t] of regstat_t;
  nrs: array [op_t] of regstat_t;
  nent: array [op_t] of array [0..1] of source_t;
  nbus: array [0..3] of bus_t;
  sel: array [0..3] of 0..NONE;
  closed: array [op_t] of boolean;
  exslot: array [0..3] of boolean;
  accept: array [0..1] of 0..NONE;
  a1busy: array [0..1] of boolean;
  budget: -8..TRACK;
  pending: array [0..1] of boolean;
  elig: array [op_t] of boolean;
  nresv: 0..2;
  ndue: array [0..1] of boolean;
  nchain: array [0..1] of array [0..3] of boolean;
  loads: 0..2;
  fixloads: 0..2;
  nerr: boolean;
  wake: boolean;
  wsh: 0..SHMAX;
  fixbit: boolean;
  revert: array [op_t] of boolean;
  hit: array [0..1] of boolean;
  returned: array [0..1] of boolean;
  kept: array [0..1] of boolean;
  keepcount: 0..2;
  nextage: array [0..1] of 0..2;
  outsidetaken: array [0..1] of boolean;
  pass: boolean;
  progress: boolean;
  ok: boolean;
  p: op_t;
  b: 0..TRACK;
begin
  -- FULL FLUSH
  -- The flush is taken as instantaneous. The registered flush runs the
  -- pipeline two more cycles with every port output suppressed, and nothing
  -- of those cycles survives the clear.
  if ev = 5 then
    cover "flush with a fill outstanding" fill[0] != FNONE | fill[1] != FNONE | rec[0].pos = F1 | rec[1].pos = F1;
    for o: op_t do
      phase[o] := KILLED;
      clearentry(o);
      squash(o);
      fill[o] := FNONE;
      rs[o].rdy := true;
      rs[o].sh := 0;
    endfor;
    undefine fport;
    for i := 0 to 3 do undefine bus[i]; bus[i].v := false; endfor;
    for i := 0 to TRACK - 1 do slot[i] := NONE; endfor;
    undefine nwait;
    flushed := true;
    ndisp := NOPS;
    settle();
    return;
  endif;

  orec := rec;
  oslot := slot;
  obus := bus;
  ors := rs;

  for o: op_t do
    kill[o] := ev >= 1 & ev <= 4 & o >= ev;
  endfor;

  -- CONFIRM AND CANCEL VECTORS
  cancel := 0;
  confirm := 0;
  for o: op_t do
    if orec[o].pos = A4 & !kill[o] then
      if orec[o].oc = HIT then
        confirm := confirm | slotbit(orec[o].slot);
      else
        cancel := cancel | slotbit(orec[o].slot);
      endif;
    endif;
  endfor;
  if eperr then
    cancel := cancel | epochbit(3);
  else
    confirm := confirm | epochbit(3);
  endif;

  -- REGISTER STATUS
  for q: op_t do
    wake := false;
    for i := 0 to 3 do
      if obus[i].v then
        if obus[i].tag = q & !meets(obus[i].sh, cancel) then
          wake := true;
          wsh := strip(obus[i].sh, confirm);
        endif;
      endif;
    endfor;
    nrs[q] := rs[q];
    if wake then
      nrs[q].rdy := true;
      nrs[q].sh := wsh;
    elsif rs[q].rdy then
      if meets(rs[q].sh, cancel) then
        nrs[q].rdy := false;
        undefine nrs[q].sh;
      else
        nrs[q].sh := strip(rs[q].sh, confirm);
      endif;
    endif;
  endfor;

  -- CAM WAKEUP
  for o: op_t do
    undefine nent[o];
    revert[o] := false;
    if isload(o) then
      hit[o] := false;
      returned[o] := false;
      kept[o] := false;
    endif;
    if phase[o] = ENTRY then
      revert[o] := issued[o] & meets(entryshadow(o), cancel);

      -- A load returned to waiting by the epoch cancel before its A+1 keeps
      -- its budget charge. A stopped wakeup marks it urgent and fresh but
      -- keeps nothing, because the entry was never charged. A load that the
      -- cancel leaves issued is not made fresh.
      if isload(o) then
        hit[o] := meets(entryshadow(o), cancel & EPOCHS);
        kept[o] := issued[o] & hit[o];
        for i := 0 to 3 do
          if obus[i].v then
            if obus[i].tag = src[o][0] & meets(obus[i].sh, cancel & EPOCHS) then hit[o] := true; endif;
          endif;
        endfor;
        returned[o] := hit[o] & (!issued[o] | revert[o]);
        cover "epoch cancel returns an issued load" revert[o] & hit[o];
      endif;
      cover "kill in the cycle of a cancel on the same entry" kill[o] & meets(entryshadow(o), cancel);
      for i := 0 to 3 do
        if obus[i].v then
          cover "cancel suppresses a wakeup of a third-level dependent"
            o = 4 & src[o][0] = obus[i].tag & meets(obus[i].sh, cancel & (EPOCH0 - 1));
        endif;
      endfor;
      nent[o] := ent[o];
      for s := 0 to nsrc(o) - 1 do
        if producer(o, s) then
          if !kill[o] then
            assert !deadbus(src[o][s]) "live op takes the tag of a killed grant";
          endif;
          wake := false;
          for i := 0 to 3 do
            if obus[i].v then
              if obus[i].tag = src[o][s] & !meets(obus[i].sh, cancel) then
                wake := true;
                wsh := strip(obus[i].sh, confirm);
              endif;
            endif;
          endfor;
          if wake then
            nent[o][s].rdy := true;
            nent[o][s].sh := wsh;
            cover "wakeup wins over a cancel in the same entry" meets(entryshadow(o), cancel);
          elsif ent[o][s].rdy then
            if meets(ent[o][s].sh, cancel) then
              nent[o][s].rdy := false;
              undefine nent[o][s].sh;
            else
              nent[o][s].sh := strip(ent[o][s].sh, confirm);
            endif;
          endif;
        endif;
      endfor;
    endif;
  endfor;

  -- FILL NOTICE ACCEPT
  -- The port's A+1 chain counts every load selected three cycles ago (a
  -- corrected one four), also one squashed or killed since, and refuses the
  -- notice in that cycle.
  for q := 0 to 1 do
    a1busy[q] := chain[q][3];
    accept[q] := NONE;
    outsidetaken[q] := false;
    nextage[q] := 0;
  endfor;
  for o: op_t do
    if isload(o) & orec[o].pos = A1 then
      assert a1busy[port(o)] "load in A+1 missing from the chain";
    endif;
  endfor;
  -- The notice of a load killed in this cycle is withdrawn, so its port's
  -- age starts again from zero.
  for o: op_t do
    if isload(o) & fill[o] = FVALID & kill[o] then
      cover "kill withdraws a refused notice" noticeage[fport[o]] > 0;
    endif;
    if isload(o) & fill[o] = FVALID & !kill[o] then
      if a1busy[fport[o]] then
        cover "fill notice waits for a load in A+1" true;
        cover "fill notice waits for a corrected load in A+1"
          exists f: 0..1 do orec[f].pos = A1 & orec[f].fix & port(f) = fport[o] endexists;
        assert nwait[o] < 4 "fill notice taken more than four cycles after its first offer";
        nwait[o] := nwait[o] + 1;
        if noticeage[fport[o]] < 2 then nextage[fport[o]] := noticeage[fport[o]] + 1; else nextage[fport[o]] := 2; endif;
      else
        accept[fport[o]] := o;
        cover "fill notice on the other load port" fport[o] != port(o);
        cover "fill notice taken in its own load's cancel cycle" orec[o].pos = A4;
      endif;
    endif;
  endfor;
  for q := 0 to 1 do
    if outside[q] then
      if a1busy[q] then
        cover "outside notice waits for a load in A+1" true;
        assert outsidewait < 4 "fill notice taken more than four cycles after its first offer";
        outsidewait := outsidewait + 1;
        if noticeage[q] < 2 then nextage[q] := noticeage[q] + 1; else nextage[q] := 2; endif;
      else
        outsidetaken[q] := true;
      endif;
    endif;
  endfor;
  for q := 0 to 1 do
    pending[q] := (outside[q] & !outsidetaken[q])
      | exists f: 0..1 do fill[f] = FVALID & fport[f] = q & accept[q] != f endexists;
  endfor;

  -- SELECT
  -- The budget holds every load charged in the last three cycles. A corrected
  -- load is charged in its select cycle and again in the next. Select does not
  -- see the kill of its own cycle, so a killed entry can still be granted and
  -- a killed load is charged like a squashed one.
  budget := TRACK - selh[0] - selh[1] - selh[2];
  budget := budget - resv - keeps;
  keepcount := 0;
  for o := 0 to 1 do
    if keep[o] then keepcount := keepcount + 1; endif;
  endfor;
  for i := 0 to 3 do sel[i] := NONE; endfor;
  for o: op_t do
    closed[o] := false;
    if phase[o] = ENTRY then
      ok := !issued[o] & !meets(entryshadow(o), cancel);
      for s := 0 to nsrc(o) - 1 do
        if producer(o, s) then
          if !nent[o][s].rdy then ok := false; endif;
        endif;
      endfor;
      -- A corrected load in its due cycle and a load with a kept charge pass
      -- the budget, which already holds their slots.
      if isload(o) & fixentry(o) & due[o] then
        cover "corrected load due with the budget closed" ok & budget < 1;
      elsif isload(o) & keep[o] then
      elsif isload(o) then
        if threshold(o) = 2 then
          if budget < 2 then
            cover "load held off by the budget" ok;
            ok := false;
          endif;
        else
          if budget < 1 then
            cover "budget holds a load off in a corrected load's A+1"
              ok & exists f: 0..1 do orec[f].pos = A1 & orec[f].fix endexists;
            ok := false;
          endif;
        endif;
      endif;

      -- PENDING NOTICE
      -- An urgent load passes only while a free A+1 no later than the
      -- notice's deadline (first offer plus four) is left for the notice. A
      -- corrected load's own A+1 is four cycles on, past the deadline from
      -- age one. A plain load's is three cycles on, so at age one it needs a
      -- free cycle in the next two and at age zero the deadline is still open.
      pass := true;
      if isload(o) then
        if pending[port(o)] then
          if fixentry(o) then
            pass := noticeage[port(o)] >= 1 | !(chain[port(o)][0] & chain[port(o)][1] & chain[port(o)][2]);
          elsif epochhit[o] then
            pass := !(noticeage[port(o)] = 1 & chain[port(o)][2] & chain[port(o)][1]);
          else
            pass := false;
          endif;
          if pass then
            cover "corrected load passes a pending fill" ok & fixentry(o);
          else
            cover "load held off by a pending fill" ok;
            ok := false;
          endif;
        endif;
        cover "AGU1 takes the last slot" ok & port(o) = 1 & budget = 1;
      endif;

      -- In the cycle after a corrected grant the port takes only another
      -- entry with fix bits, whose EX comes a cycle later.
      if ok & fixonly[part[o]] & !fixentry(o) then
        cover "closed cycle holds off a plain entry" true;
        closed[o] := true;
        ok := false;
      endif;
      elig[o] := ok;
    else
      elig[o] := false;
    endif;
  endfor;

  -- Urgent entries go ahead of older plain entries.
  for round := 0 to 1 do
    for o: op_t do
      if elig[o] & sel[part[o]] = NONE & (round = 1 | urgententry(o)) then
        sel[part[o]] := o;
        cover "load granted on its kept charge with the budget closed"
          isload(o) & keep[o] & budget < threshold(o);
        cover "fresh port grants a load on the lower threshold"
          isload(o) & !keep[o] & !(fixentry(o) & due[o]) & budget < 2
          & (port(o) = 0) = swap & freshport(port(o));
        cover "corrected grant ahead of an older entry"
          round = 0 & exists f: op_t do f < o & elig[f] & part[f] = part[o] endexists;
        cover "corrected grant right after a corrected grant" fixonly[part[o]] & fixentry(o);
        cover "entry granted in its kill cycle" kill[o];
        cover "load granted in its kill cycle" kill[o] & isload(o);
        cover "corrected entry granted in its kill cycle" kill[o] & fixentry(o);
      endif;
    endfor;
  endfor;

  -- An op that found an error in S + 2 is due for select in S + 4. Only an
  -- older entry with fix bits may take that cycle. Two loads never fill the
  -- A+1 chain, so a pending notice cannot hold it off here.
  for o: op_t do
    if !isundefined(fixage[o]) then
      if fixage[o] = 2 & sel[part[o]] != o then
        if sel[part[o]] < o & fixentry(sel[part[o]]) then
          undefine fixage[o];
        else
          error "corrected op not selected in S + 4";
        endif;
      endif;
    endif;
  endfor;

  -- PIPELINE STAGES
  for i := 0 to 3 do
    undefine nbus[i];
    nbus[i].v := false;
    exslot[i] := false;
  endfor;

  -- The watchdog counts only cycles with nothing in flight. A cycle in which
  -- rename or the LSU holds back counts as progress, so it fires only on paths
  -- where the cluster alone stops moving.
  progress := ev != 0 | d != 0 | accept[0] != NONE | accept[1] != NONE | outsidetaken[0] | outsidetaken[1];
  for o: op_t do
    if (phase[o] = PRE & !kill[o]) | fill[o] = FWAIT | orec[o].pos != IDLE then progress := true; endif;
  endfor;
  nerr := false;
  loads := fixload;
  fixloads := 0;
  nresv := 0;
  for q := 0 to 1 do ndue[q] := false; endfor;

  for o: op_t do
    if kill[o] then
      if orec[o].pos = A2 | orec[o].pos = A3 | orec[o].pos = A4 then
        slot[orec[o].slot] := NONE;
      endif;
      squash(o);

    -- The port's registered kill of the select cycle drops a killed grant
    -- before it reads, launches late or reserves anything.
    elsif orec[o].pos = RR & orec[o].late then
      squash(o);

    elsif orec[o].pos != IDLE then
      switch orec[o].pos

      case RR:
        cover "load cancel squashes a selected grandchild" o = 3 & meets(orec[o].sh, cancel & (EPOCH0 - 1));
        for s := 0 to nsrc(o) - 1 do rec[o].rd[s] := arrayread(src[o][s]); endfor;
        undefine rec[o].late;

        -- LATE LAUNCH
        if orec[o].fix & !isload(o) & !meets(orec[o].sh, cancel) then
          assert !nbus[part[o]].v "port used twice in one cycle";
          nbus[part[o]].v := true;
          nbus[part[o]].tag := o;
          nbus[part[o]].sh := strip(orec[o].sh, confirm);
        endif;

        if meets(orec[o].sh, cancel) then
          squash(o);
        else
          rec[o].sh := strip(orec[o].sh, confirm);
          if orec[o].fix then
            rec[o].pos := RC;
          else
            assert !exslot[part[o]] "port used twice in one cycle";
            exslot[part[o]] := true;
            if isload(o) then rec[o].pos := AG; else rec[o].pos := EX; endif;
          endif;
        endif;

      -- The operand mux picks R1, R2 or the corrected word as EX would, and
      -- the single-bit syndrome is dropped.
      case RC:
        rec[o].val := true;
        for s := 0 to nsrc(o) - 1 do
          assert !bypassed(o, s) "corrected op takes a bypass in RC";
          if !operand(o, s, corrected(orec[o].rd[s])) then rec[o].val := false; endif;
        endfor;
        rec[o].err := 0;
        undefine rec[o].rd;
        if meets(orec[o].sh, cancel) then
          squash(o);
        else
          rec[o].sh := strip(orec[o].sh, confirm);
          assert !exslot[part[o]] "port used twice in one cycle";
          exslot[part[o]] := true;
          if isload(o) then rec[o].pos := AG; else rec[o].pos := EX; endif;
        endif;

      case EX:
        if orec[o].fix then
          if !isundefined(fixage[o]) then
            assert fixage[o] = LATE "corrected op executes five cycles after its first EX";
            undefine fixage[o];
          endif;
        else
          rec[o].val := operand(o, 0, orec[o].rd[0]) & operand(o, 1, orec[o].rd[1]);
          rec[o].err := singlebit(o);
          undefine rec[o].rd;
        endif;
        rec[o].pos := R1;
        if meets(orec[o].sh, cancel) then
          squash(o);
        else
          rec[o].sh := strip(orec[o].sh, confirm);
          if rec[o].err != 0 then nerr := true; endif;
        endif;

      case R1:
        cover "read-epoch cancel squashes a clean sibling" orec[o].err = 0 & meets(orec[o].sh, cancel & (SHMAX - EPOCH0 + 1));
        if orec[o].err != 0 then
          assert !orec[o].fix "corrected op raised a single-bit replay";
        endif;
        if meets(orec[o].sh, cancel) then
          if orec[o].err != 0 then
            for s := 0 to 1 do
              if (orec[o].err & (1 << s)) != 0 then ent[o][s].fix := true; endif;
            endfor;
            fixage[o] := 1;
          endif;
          issued[o] := false;
          droprec(o);
        else
          assert orec[o].err = 0 "operand error not squashed";
          assert strip(orec[o].sh, confirm) = 0 "completion under an unresolved shadow";
          assert orec[o].val "completion with a wrong operand";
          assert phase[o] = ENTRY "completion twice";
          phase[o] := DONE;
          progress := true;
          rfok[o] := true;
          clearentry(o);
          rec[o].pos := R2;
          rec[o].sh := 0;
          undefine rec[o].err;
        endif;

      case R2, A5, F4:
        droprec(o);

      -- LOAD
      case AG:
        if orec[o].fix then
          if !isundefined(fixage[o]) then
            assert fixage[o] = LATE "corrected op executes five cycles after its first EX";
            undefine fixage[o];
          endif;
        endif;
        if meets(orec[o].sh, cancel) then
          cover "dependent load squashed in its address cycle" true;
          squash(o);
        else
          assert strip(orec[o].sh, confirm) = 0 "address sent under an unresolved shadow";
          rec[o].sh := 0;
          if !orec[o].fix then
            rec[o].val := operand(o, 0, orec[o].rd[0]);
            rec[o].err := singlebit(o);
            undefine rec[o].rd;
          endif;
          rec[o].pos := A1;
        endif;

      case A1:
        if orec[o].err != 0 then
          assert !orec[o].fix "corrected op raised a single-bit replay";
          ent[o][0].fix := true;
          fixage[o] := 1;
          issued[o] := false;
          droprec(o);
          nresv := nresv + 1;
          ndue[o] := true;
        else
          -- Only a slot free at the start of the cycle can be taken, so a
          -- slot freed in A + 4 is taken again from A + 5.
          cover "corrected load takes its slot" orec[o].fix;
          b := TRACK;
          for i := 0 to TRACK - 1 do
            if oslot[i] = NONE & slot[i] = NONE & b = TRACK then b := i; endif;
          endfor;
          assert b < TRACK "tracker over-subscribed";
          slot[b] := o;
          rec[o].slot := b;
          rec[o].sh := slotbit(b);
          undefine rec[o].err;
          rec[o].pos := A2;
          nbus[2 + port(o)].v := true;
          nbus[2 + port(o)].tag := o;
          nbus[2 + port(o)].sh := slotbit(b);
        endif;

      case A2:
        rec[o].pos := A3;

      case A3:
        rec[o].pos := A4;

      case A4:
        slot[orec[o].slot] := NONE;
        switch orec[o].oc
          case HIT:
            assert orec[o].val "load completes with a wrong address";
            assert phase[o] = ENTRY "completion twice";
            phase[o] := DONE;
            rfok[o] := true;
            clearentry(o);
            rec[o].pos := A5;
            rec[o].sh := 0;
            undefine rec[o].slot;
            undefine rec[o].oc;
          case MISS:
            assert orec[o].val "miss sent with a wrong address";
            phase[o] := OWNED;
            clearentry(o);
            droprec(o);
          case FWD:
            cover "forwarding replay reverts the load" true;
            cover "forwarding replay reverts a corrected load" orec[o].fix;
            issued[o] := false;
            droprec(o);
        endswitch;

      -- FILL
      case F1:
        rec[o].pos := F2;

      case F2:
        rec[o].pos := F3;

      case F3:
        assert phase[o] = OWNED "fill completes a load it does not own";
        phase[o] := DONE;
        progress := true;
        rfok[o] := true;
        rec[o].pos := F4;

      else
        error "record in an unexpected stage";
      endswitch;
    endif;
  endfor;

  -- FILL NOTICE LAUNCH
  for q := 0 to 1 do
    if accept[q] != NONE then
      p := accept[q];
      assert !nbus[2 + q].v "fill notice and load broadcast on one bus";
      fill[p] := FNONE;
      undefine fport[p];
      undefine nwait[p];
      undefine rec[p];
      rec[p].pos := F1;
      rec[p].sh := 0;
      rec[p].val := true;
      nbus[2 + q].v := true;
      nbus[2 + q].tag := p;
      nbus[2 + q].sh := 0;
    endif;
  endfor;

  -- ISSUE
  -- A plain ALU op launches its tag in its select cycle with this cycle's
  -- read epoch. A corrected op launches from RR and adds no epoch.
  for q := 0 to 1 do
    nchain[q][0] := false;
    nchain[q][1] := chain[q][0];
    nchain[q][2] := chain[q][1];
    nchain[q][3] := chain[q][2];
    if sel[2 + q] != NONE then
      if isload(sel[2 + q]) then
        if fixentry(sel[2 + q]) then
          nchain[q][0] := true;
        else
          assert !chain[q][0] "plain and corrected load in one step of the chain";
          nchain[q][1] := true;
        endif;
      endif;
    endif;
  endfor;
  for i := 0 to 3 do
    fixonly[i] := false;
    if sel[i] != NONE then
      p := sel[i];
      issued[p] := true;
      if isload(p) then
        epochhit[p] := false;
        keep[p] := false;
        fresh[p] := false;
        freshage[p] := 0;
      endif;
      undefine rec[p];
      rec[p].fix := fixentry(p);
      rec[p].late := kill[p];
      fixonly[i] := rec[p].fix;
      rec[p].sh := 0;
      for s := 0 to nsrc(p) - 1 do
        if producer(p, s) then rec[p].sh := rec[p].sh | nent[p][s].sh; endif;
      endfor;
      rec[p].pos := RR;
      if isload(p) then
        loads := loads + 1;
        if rec[p].fix then fixloads := fixloads + 1; endif;
      elsif !rec[p].fix then
        rec[p].sh := rec[p].sh | epochbit(0);
        assert !nbus[i].v "port used twice in one cycle";
        nbus[i].v := true;
        nbus[i].tag := p;
        nbus[i].sh := rec[p].sh;
      endif;
    endif;
  endfor;

  -- ENTRY AND REGISTER STATUS WRITE
  for o: op_t do
    if phase[o] = ENTRY then
      if revert[o] then issued[o] := false; endif;

      -- A new hit restarts the window. The kept charge ends with it, because
      -- the load may wait for a plain load that needs the budget.
      if isload(o) then
        epochhit[o] := epochhit[o] | hit[o];
        if returned[o] then
          fresh[o] := true;
          freshage[o] := 0;
          keep[o] := keep[o] | kept[o];
        elsif freshage[o] = 4 then
          cover "kept charge ends with the window" keep[o];
          fresh[o] := false;
          freshage[o] := 0;
          keep[o] := false;
        elsif fresh[o] then
          freshage[o] := freshage[o] + 1;
        endif;
      endif;
      for s := 0 to nsrc(o) - 1 do
        fixbit := ent[o][s].fix;
        ent[o][s] := nent[o][s];
        ent[o][s].fix := fixbit;
      endfor;
    endif;
  endfor;
  for q: op_t do
    if phase[q] = KILLED | kill[q] then
      rs[q].rdy := true;
      rs[q].sh := 0;
    else
      rs[q] := nrs[q];
    endif;
  endfor;

  -- DISPATCH DS2
  for o: op_t do
    if o >= ndisp & o < ndisp + d & phase[o] = PRE & !kill[o] then
      phase[o] := ENTRY;
      issued[o] := false;
      undefine ent[o];
      if isload(o) then
        epochhit[o] := false;
        keep[o] := false;
        fresh[o] := false;
        freshage[o] := 0;
      endif;
      for s := 0 to nsrc(o) - 1 do
        ent[o][s].fix := false;
        if !producer(o, s) then
          ent[o][s].rdy := true;
          ent[o][s].sh := 0;
        elsif src[o][s] >= ndisp then
          ent[o][s].rdy := false;
        else
          p := src[o][s];
          assert !deadbus(p) "live op takes the tag of a killed grant";
          cover "dispatch in its producer's broadcast cycle"
            exists i: 0..3 do nbus[i].v & nbus[i].tag = p endexists;
          cover "dispatch woken by this cycle's bus" nrs[p].rdy & !ors[p].rdy;
          cover "dispatch in the cycle of a cancel on its source" ors[p].rdy & meets(ors[p].sh, cancel);
          copystatus(ent[o][s], nrs[p]);
        endif;
      endfor;
    endif;
  endfor;
  ndisp := ndisp + d;

  -- KILL
  if ev >= 1 & ev <= 4 then
    killpt := ev;
    for o: op_t do
      if kill[o] then
        phase[o] := KILLED;
        clearentry(o);
        if isload(o) then undefine fport[o]; undefine nwait[o]; endif;
        fill[o] := FNONE;
      endif;
    endfor;
  endif;

  -- WATCHDOG
  if progress then
    idle := 0;
  else
    assert idle + 1 < WATCHDOG "no progress for the watchdog period";
    idle := idle + 1;
  endif;

  -- REGISTERED STATE
  for o: op_t do
    if !isundefined(fixage[o]) then
      if fixage[o] < AGEMAX then fixage[o] := fixage[o] + 1; endif;
    endif;
  endfor;
  bus := nbus;
  eperr := nerr;
  selh[2] := selh[1];
  selh[1] := selh[0];
  selh[0] := loads;
  fixload := fixloads;
  resv := nresv;
  keeps := keepcount;
  due := ndue;
  noticeage := nextage;
  for q := 0 to 1 do
    if outsidetaken[q] then outside[q] := false; outsidewait := 0; endif;
  endfor;
  chain := nchain;
  swap := !swap;
  age();
  fold();
  if finished() then settle(); endif;
end;

-- RULES
-- A branch kill is taken at L1 or at G, and a full flush anywhere. In shape 6
-- a kill at G would leave L1 without its base, so only L1 is killed there.
ruleset d: 0..DMAX; ev: 0..5 do
  rule "clock"
    !finished() & outcomes_known() & (d = 0 | ndisp + d <= killpt)
    & (ev = 0 | ((ev = 1 | (ev = 3 & src[1][0] != 3)) & killpt = NONE & !flushed) | (ev = 5 & !flushed))
  ==>
  begin
    clock(d, ev);
  end;
end;

ruleset o: 0..1; k: outcome_t do
  rule "lsu outcome"
    rec[o].pos = A4 & isundefined(rec[o].oc) & (k = HIT | adv[o] < ADVMAX)
  ==>
  begin
    rec[o].oc := k;
    if k != HIT then adv[o] := adv[o] + 1; endif;
    if k = MISS then fill[o] := FWAIT; endif;
  end;
end;

ruleset o: 0..1; q: 0..1 do
  rule "lsu fill notice valid"
    fill[o] = FWAIT & !outside[q] & !exists f: 0..1 do f != o & fill[f] = FVALID & fport[f] = q endexists
  ==>
  begin
    fill[o] := FVALID;
    fport[o] := q;
    nwait[o] := 0;
  end;
end;

-- The LSU may offer one notice of a load that missed before the run, only
-- while a load of the model is still to be granted. Its broadcast has no
-- reader and is left out.
ruleset q: 0..1 do
  rule "lsu outside notice valid"
    outsideleft & !outside[q]
    & !exists f: 0..1 do fill[f] = FVALID & fport[f] = q endexists
    & exists o: 0..1 do phase[o] = PRE | phase[o] = ENTRY endexists
  ==>
  begin
    outside[q] := true;
    outsideleft := false;
    outsidewait := 0;
  end;
end;

-- A bit flips in X, Z or the result of a load.
ruleset r: reg_t do
  rule "register bit flip"
    flips > 0 & !flip[r] & (r >= EXT | (r < 2 & rfok[r]))
    & exists o: op_t do
        (phase[o] = PRE | phase[o] = ENTRY) & (src[o][0] = r | (!isload(o) & src[o][1] = r))
      endexists
  ==>
  begin
    cover "bit flip on a value written by a replayed load" r < 2 & adv[r] > 0;
    flip[r] := true;
    flips := flips - 1;
  end;
end;

-- Finished runs stay put, so any other state without a successor is a deadlock.
rule "finished"
  finished()
==>
begin
end;

-- START STATES
-- Shapes: 0 two loads into C; 1 L1 chases L0; 2 L1 joins at G and K reads C,
-- and L1 has a base of its own;
-- 3 C and G are siblings on separate ALU partitions and K joins them; 4 as 3
-- with C, G and K in ALU0, so two readers of X share one partition; 5 L1 takes
-- its base from C; 6 L1 takes its base from G, which joins C and L0.
-- L1 runs on either AGU in shape 0, on AGU0 in shapes 2, 5 and 6 and on AGU1
-- in the others.
-- In shapes 5 and 6 L1 is dispatched before its producer and waits for its tag
-- like that of a producer in flight, and a kill at L1 also kills it.
ruleset shape: 0..6; l1port: 0..1 do
  startstate "graph"
  begin
    src[0][0] := EXT;  src[0][1] := NOSRC;
    src[1][0] := EXT;  src[1][1] := NOSRC;
    switch shape
      case 0:
        src[2][0] := 0;  src[2][1] := 1;
        src[3][0] := 2;  src[3][1] := EXT;
        src[4][0] := 3;  src[4][1] := EXT;
      case 1:
        src[1][0] := 0;
        src[2][0] := 1;  src[2][1] := EXT;
        src[3][0] := 2;  src[3][1] := 0;
        src[4][0] := 3;  src[4][1] := EXT;
      case 2:
        src[1][0] := EXT2;
        src[2][0] := 0;  src[2][1] := EXT;
        src[3][0] := 2;  src[3][1] := 1;
        src[4][0] := 3;  src[4][1] := 2;
      case 3, 4:
        src[2][0] := 0;  src[2][1] := EXT;
        src[3][0] := 1;  src[3][1] := EXT;
        src[4][0] := 2;  src[4][1] := 3;
      case 5:
        src[1][0] := 2;
        src[2][0] := EXT;  src[2][1] := EXT2;
        src[3][0] := 1;  src[3][1] := EXT;
        src[4][0] := 3;  src[4][1] := 2;
      case 6:
        src[1][0] := 3;
        src[2][0] := EXT;  src[2][1] := EXT2;
        src[3][0] := 2;  src[3][1] := 0;
        src[4][0] := 1;  src[4][1] := EXT;
    endswitch;
    part[0] := 2;
    if shape = 0 then
      part[1] := 2 + l1port;
    elsif shape = 2 | shape = 5 | shape = 6 then
      part[1] := 2;
    else
      part[1] := 3;
    endif;
    part[2] := 0;
    if shape = 4 then part[3] := 0; else part[3] := 1; endif;
    part[4] := 0;

    for o: op_t do
      phase[o] := PRE;
      undefine issued[o];
      undefine ent[o];
      undefine rec[o];
      rec[o].pos := IDLE;
      fill[o] := FNONE;
      adv[o] := 0;
      rs[o].rdy := false;
      undefine rs[o].sh;
      rfok[o] := false;
      undefine fixage[o];
    endfor;
    undefine fport;
    for r: reg_t do flip[r] := false; endfor;
    flips := FLIPS;
    for i := 0 to 3 do undefine bus[i]; bus[i].v := false; endfor;
    for i := 0 to TRACK - 1 do slot[i] := NONE; endfor;
    for i := 0 to 2 do selh[i] := 0; endfor;
    fixload := 0;
    clearloadport();
    undefine nwait;
    for i := 0 to 3 do fixonly[i] := false; endfor;
    for o := 0 to 1 do
      epochhit[o] := false;
      keep[o] := false;
      fresh[o] := false;
      freshage[o] := 0;
    endfor;
    outsideleft := shape = 5;
    swap := false;
    eperr := false;
    ndisp := 0;
    idle := 0;
    killpt := NONE;
    flushed := false;
  end;
end;

-- INVARIANTS
invariant "tracker slot held only by a load between A+1 and A+4"
  forall i: 0..TRACK-1 do
    slot[i] != NONE ->
      (rec[slot[i]].pos = A2 | rec[slot[i]].pos = A3 | rec[slot[i]].pos = A4)
  endforall
  & forall o: 0..1 do
      (rec[o].pos = A2 | rec[o].pos = A3 | rec[o].pos = A4) -> slot[rec[o].slot] = o
    endforall;

invariant "no lost wakeup"
  forall p: op_t do
    phase[p] = DONE -> (rfok[p] & rs[p].rdy & rs[p].sh = 0)
  endforall
  & forall o: op_t do
      phase[o] = ENTRY ->
        forall s: 0..1 do
          (s < nsrc(o) & producer(o, s)) ->
            (phase[src[o][s]] = DONE -> (ent[o][s].rdy & ent[o][s].sh = 0))
        endforall
    endforall;

function liveshadow(x: 0..SHMAX): boolean;
begin
  if meets(x, epochbit(0)) then return false; endif;
  for i := 0 to TRACK - 1 do
    if meets(x, slotbit(i)) & slot[i] = NONE then return false; endif;
  endfor;
  return true;
end;

invariant "every shadow bit names an unresolved load or epoch"
  forall o: op_t do
    (phase[o] = ENTRY ->
       forall s: 0..1 do
         (s < nsrc(o) & producer(o, s)) -> (ent[o][s].rdy -> liveshadow(ent[o][s].sh))
       endforall)
    & ((phase[o] = ENTRY | phase[o] = OWNED) -> (rs[o].rdy -> liveshadow(rs[o].sh)))
    & (rec[o].pos != IDLE -> (phase[o] = KILLED | liveshadow(rec[o].sh)))
  endforall
  & forall i: 0..3 do
      bus[i].v -> (phase[bus[i].tag] = KILLED | liveshadow(bus[i].sh))
    endforall;

-- The model finds that an op gets fix bits only once both sources are final,
-- so a corrected op never holds an inherited bit and never meets a bypass.
invariant "a corrected op carries no inherited bit before its address cycle"
  forall o: op_t do
    (rec[o].pos = RR | rec[o].pos = RC | rec[o].pos = EX | rec[o].pos = AG)
      -> (rec[o].fix -> rec[o].sh = 0)
  endforall;

-- The fresh bit ends with a grant and with the entry.
invariant "a fresh load waits and carries the epoch flag"
  forall o: 0..1 do fresh[o] -> (phase[o] = ENTRY & epochhit[o] & !issued[o]) endforall;

-- A killed grant is dropped in RR, so it never reaches EX, the LSU or a
-- completion, and a record of a killed op is always such a grant.
invariant "a killed op holds no record past RR"
  forall o: op_t do
    (phase[o] = KILLED -> (rec[o].pos = IDLE | (rec[o].pos = RR & rec[o].late)))
    & (rec[o].pos = RR -> (rec[o].late -> phase[o] = KILLED))
  endforall;
