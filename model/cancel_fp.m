-- CONFIGURATION
const
  NOPS: 4;                 -- L0 L1 F T in program order
  EXT: 4;                  -- registers written outside the model, always ready
  EXT2: 5;
  NOSRC: 6;
  NONE: 4;                 -- no op, free slot
  NSRC: 3;
  TRACK: 2;                -- tracker slots
  SHMAX: 3;                -- one shadow bit per slot
  ADVMAX: 1;               -- misses or forwarding replays per load
  FLIPS: 1;                -- single-bit register errors per run
  DMAX: 2;                 -- micro-ops entering DS2 per cycle
  WATCHDOG: 16;            -- cycles with nothing in flight
  LATE: 5;                 -- corrected EX1, cycles after the EX1 that found the error
  AGEMAX: 7;
  FPP: 2;                  -- FP partition, port and bus
  FLUSH: 4;                -- event number of the full flush

type
  op_t: 0..NOPS-1;
  reg_t: 0..EXT2;
  src_t: 0..NSRC-1;
  part_t: 0..2;            -- AGU0 AGU1 FP
  phase_t: enum { PRE, ENTRY, OWNED, DONE, KILLED };
  pos_t: enum { IDLE, RR, RC, E1, E2, E3, E4, R1, R2, AG, A1, A2, A3, A4, A5, F1, F2, F3, F4 };
  outcome_t: enum { HIT, MISS, FWD };
  read_t: enum { RGOOD, RBAD, RFLIP };
  fill_t: enum { FNONE, FWAIT, FVALID };

  source_t: record
    rdy: boolean;
    sh: 0..SHMAX;
    fix: boolean;          -- reissue on the corrected path
  end;

  sources_t: array [src_t] of source_t;

  record_t: record
    pos: pos_t;
    sh: 0..SHMAX;
    val: boolean;          -- result or address built from final operands
    rd: array [src_t] of read_t;
    err: 0..7;             -- sources whose check bits failed in EX1 or A
    slot: 0..TRACK-1;
    oc: outcome_t;
    fix: boolean;          -- on the corrected path
    late: boolean;         -- killed in its select cycle, dropped in RR
  end;

  records_t: array [op_t] of record_t;
  written_t: array [op_t] of boolean;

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
  src: array [op_t] of array [src_t] of 0..NOSRC;
  part: array [op_t] of part_t;

  phase: array [op_t] of phase_t;
  issued: array [op_t] of boolean;
  ent: array [op_t] of sources_t;
  rec: records_t;
  fill: array [op_t] of fill_t;
  fport: array [0..1] of 0..1;           -- load port the LSU offers the notice on
  adv: array [op_t] of 0..ADVMAX;

  bus: array [part_t] of bus_t;          -- LD0 LD1 FP
  rs: array [op_t] of regstat_t;
  rfok: written_t;                       -- array holds the final value
  flip: array [reg_t] of boolean;        -- no scrub, kept to the end of the run
  flips: 0..FLIPS;

  slot: array [0..TRACK-1] of 0..NONE;
  selh: array [0..2] of 0..2;            -- loads charged one, two, three cycles ago
  fixload: 0..2;                         -- corrected loads selected last cycle
  swap: boolean;

  fixonly: array [part_t] of boolean;    -- last grant took the corrected path
  fixage: array [op_t] of 0..AGEMAX;     -- cycles since the check that found the error

  ndisp: 0..NOPS;
  idle: 0..WATCHDOG;
  killpt: 0..NOPS;
  flushed: boolean;

-- HELPERS
function isload(o: op_t): boolean;
begin
  return o < 2;
end;

function slotbit(s: 0..TRACK-1): 0..SHMAX;
begin
  return 1 << s;
end;

function meets(a: 0..SHMAX; b: 0..SHMAX): boolean;
begin
  return (a & b) != 0;
end;

function strip(a: 0..SHMAX; b: 0..SHMAX): 0..SHMAX;
begin
  return a & (SHMAX - b);
end;

function nsrc(o: op_t): 1..NSRC;
begin
  if isload(o) then return 1; else return NSRC; endif;
end;

function producer(o: op_t; s: src_t): boolean;
begin
  return src[o][s] < NOPS;
end;

function reads(o: op_t; r: reg_t): boolean;
begin
  return exists s: src_t do s < nsrc(o) & src[o][s] = r endexists;
end;

-- A killed grant's launch stays on the bus for the compares of K + 1.
function deadbus(q: op_t): boolean;
begin
  return exists i: part_t do bus[i].v & bus[i].tag = q & phase[q] = KILLED endexists;
end;

-- The shadow of an entry is the OR of the shadows of its ready sources.
function shadowof(e: sources_t; n: 1..NSRC): 0..SHMAX;
var x: 0..SHMAX;
begin
  x := 0;
  for s := 0 to n - 1 do
    if e[s].rdy then x := x | e[s].sh; endif;
  endfor;
  return x;
end;

function entryshadow(o: op_t): 0..SHMAX;
begin
  return shadowof(ent[o], nsrc(o));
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

-- A source is valid from its producer's broadcast until a cancel takes it
-- back. This follows the producer's pipeline, not the CAM.
function launched(r: records_t; p: op_t): boolean;
begin
  if phase[p] = DONE then return true; endif;
  switch r[p].pos
    case A2, A3, E3, E4, R1, F1, F2, F3: return true;
    case A4: return r[p].oc = HIT;
    else return false;
  endswitch;
end;

-- Value seen by an operand in EX1 (A for a load): R1 when the producer's last
-- execute cycle was the cycle before, R2 the cycle before that, and otherwise
-- what RR read from the array. The records are those at the start of the cycle.
function operand(r: records_t; o: op_t; s: src_t; rdval: read_t): boolean;
var p: op_t;
begin
  if producer(o, s) then
    p := src[o][s];
    switch r[p].pos
      case A4: return r[p].val & r[p].oc = HIT;
      case R1, R2, A5, F3, F4: return r[p].val;
      else
    endswitch;
  endif;
  return rdval = RGOOD;
end;

function bypassed(r: records_t; o: op_t; s: src_t): boolean;
begin
  if producer(o, s) then
    switch r[src[o][s]].pos
      case R1, R2, A4, A5, F3, F4: return true;
      else
    endswitch;
  endif;
  return false;
end;

-- RR sees every write made up to the end of the cycle before.
function arrayread(ok: written_t; r: 0..NOSRC): read_t;
begin
  if r = NOSRC then return RGOOD; endif;
  if flip[r] then return RFLIP; endif;
  if r >= EXT then return RGOOD; endif;
  if ok[r] then return RGOOD; else return RBAD; endif;
end;

-- Sources whose word came from the register file with a flipped bit.
function singlebit(r: records_t; o: op_t): 0..7;
var x: 0..7;
begin
  x := 0;
  for s := 0 to nsrc(o) - 1 do
    if !bypassed(r, o, s) & r[o].rd[s] = RFLIP then x := x | (1 << s); endif;
  endfor;
  return x;
end;

-- RC passes every register-file word through the correction.
function corrected(x: read_t): read_t;
begin
  if x = RFLIP then return RGOOD; endif;
  return x;
end;

function fixentry(o: op_t): boolean;
begin
  return exists s: src_t do s < nsrc(o) & ent[o][s].fix endexists;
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
  for i: part_t do
    undefine bus[i];
    bus[i].v := false;
    fixonly[i] := false;
  endfor;
  for i := 0 to 2 do selh[i] := 0; endfor;
  fixload := 0;
  swap := false;
  idle := 0;
  killpt := NONE;
end;

-- State that can no longer be read is set to one value, so that states which
-- differ only there are stored once. This removes no behaviour.
procedure fold();
begin
  if forall o: 0..1 do phase[o] != PRE & phase[o] != ENTRY endforall then
    for i := 0 to 2 do selh[i] := 0; endfor;
    fixload := 0;
    swap := false;
  endif;
  for r: reg_t do
    if !exists o: op_t do (phase[o] = PRE | phase[o] = ENTRY) & reads(o, r) endexists then
      flip[r] := false;
    endif;
  endfor;
end;

-- ONE CLOCK CYCLE
procedure clock(d: 0..DMAX; ev: 0..FLUSH);
var
  cancel: 0..SHMAX;
  confirm: 0..SHMAX;
  kill: array [op_t] of boolean;
  orec: records_t;
  orfok: written_t;
  oslot: array [0..TRACK-1] of 0..NONE;
  obus: array [part_t] of bus_t;
  ors: array [op_t] of regstat_t;
  nrs: array [op_t] of regstat_t;
  nent: array [op_t] of sources_t;
  nbus: array [part_t] of bus_t;
  sel: array [part_t] of 0..NONE;
  closed: array [op_t] of boolean;
  exslot: array [part_t] of boolean;
  wrslot: boolean;
  accept: array [0..1] of 0..NONE;
  a1busy: array [0..1] of boolean;
  budget: -6..TRACK;
  loads: 0..2;
  fixloads: 0..2;
  wake: boolean;
  woken: 0..NSRC;
  allwoken: array [op_t] of boolean;
  wsh: 0..SHMAX;
  fixbit: boolean;
  revert: array [op_t] of boolean;
  progress: boolean;
  ok: boolean;
  p: op_t;
  b: 0..TRACK;
begin
  -- FULL FLUSH
  -- The flush is taken as instantaneous. The registered flush runs the
  -- pipeline two more cycles with every port output suppressed, and nothing
  -- of those cycles survives the clear.
  if ev = FLUSH then
    cover "flush with an FP op in flight" exists o: op_t do !isload(o) & rec[o].pos != IDLE endexists;
    for o: op_t do
      phase[o] := KILLED;
      clearentry(o);
      squash(o);
      fill[o] := FNONE;
      rs[o].rdy := true;
      rs[o].sh := 0;
    endfor;
    undefine fport;
    for i: part_t do undefine bus[i]; bus[i].v := false; endfor;
    for i := 0 to TRACK - 1 do slot[i] := NONE; endfor;
    flushed := true;
    ndisp := NOPS;
    settle();
    return;
  endif;

  orec := rec;
  orfok := rfok;
  oslot := slot;
  obus := bus;
  ors := rs;

  for o: op_t do
    kill[o] := ev >= 1 & ev < FLUSH & o >= ev;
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

  -- REGISTER STATUS
  for q: op_t do
    wake := false;
    for i: part_t do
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
  -- A cancel that meets any source of an issued entry sends the entry back
  -- to waiting.
  for o: op_t do
    undefine nent[o];
    revert[o] := false;
    allwoken[o] := false;
    if phase[o] = ENTRY then
      for s := 0 to nsrc(o) - 1 do
        if issued[o] & ent[o][s].rdy then
          if meets(ent[o][s].sh, cancel) then revert[o] := true; endif;
        endif;
      endfor;
      cover "kill in the cycle of a cancel on the same entry" kill[o] & meets(entryshadow(o), cancel);
      cover "three-source entry holds two load bits" o = 3 & entryshadow(o) = SHMAX;
      cover "cancel reverts a three-source entry through its third source"
        o = 3 & revert[o] & forall s: src_t do ent[o][s].rdy endforall
        & meets(ent[o][2].sh, cancel) & !meets(ent[o][0].sh | ent[o][1].sh, cancel);
      cover "cancel reverts the FMA and clears a source of its waiting consumer"
        o = 3 & revert[2] & meets(entryshadow(o), cancel);
      nent[o] := ent[o];
      woken := 0;
      for s := 0 to nsrc(o) - 1 do
        if producer(o, s) then
          if !kill[o] then
            assert !deadbus(src[o][s]) "live op takes the tag of a killed grant";
          endif;
          wake := false;
          for i: part_t do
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
            woken := woken + 1;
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
      allwoken[o] := woken = NSRC;
    endif;
  endfor;

  -- FILL NOTICE ACCEPT
  -- A corrected load is in A + 1 one cycle later than a plain load selected
  -- with it, and blocks the notice in that cycle.
  for q := 0 to 1 do
    a1busy[q] := false;
    accept[q] := NONE;
  endfor;
  for o: op_t do
    if isload(o) & orec[o].pos = A1 then a1busy[part[o]] := true; endif;
  endfor;
  for o: op_t do
    if isload(o) & fill[o] = FVALID & !kill[o] then
      if a1busy[fport[o]] then
        cover "fill notice waits for a load in A+1" true;
      else
        accept[fport[o]] := o;
        cover "fill notice on the other load port" fport[o] != part[o];
        cover "fill notice taken in its own load's cancel cycle" orec[o].pos = A4;
      endif;
    endif;
  endfor;

  -- SELECT
  -- The budget holds every load charged in the last three cycles. A corrected
  -- load is charged in its select cycle and again in the next. Select does not
  -- see the kill of its own cycle, so a killed entry can still be granted.
  budget := TRACK - selh[0] - selh[1] - selh[2];
  for i: part_t do sel[i] := NONE; endfor;
  for o: op_t do
    closed[o] := false;
    if phase[o] = ENTRY then
      ok := !issued[o] & !meets(entryshadow(o), cancel);
      for s := 0 to nsrc(o) - 1 do
        if !nent[o][s].rdy then ok := false; endif;
      endfor;
      if isload(o) then
        if (part[o] = 0) = swap then
          if budget < 2 then
            cover "load held off by the budget" ok;
            ok := false;
          endif;
        else
          if budget < 1 then ok := false; endif;
        endif;
        for f: op_t do
          if isload(f) & fill[f] = FVALID & fport[f] = part[o] & accept[part[o]] != f then
            cover "load held off by a pending fill" ok;
            ok := false;
          endif;
        endfor;
      endif;

      -- In the cycle after a corrected grant the port takes only another
      -- entry with fix bits, because the corrected op uses the EX, broadcast
      -- and write slots of an op selected in this cycle.
      if ok & fixonly[part[o]] & !fixentry(o) then
        cover "closed cycle holds off a plain entry" true;
        closed[o] := true;
        ok := false;
      endif;
      if ok & sel[part[o]] = NONE then
        sel[part[o]] := o;
        if !kill[o] then
          for s := 0 to nsrc(o) - 1 do
            if producer(o, s) then
              assert launched(orec, src[o][s]) "issue before all sources are valid";
            endif;
          endfor;
        endif;
        cover "FMA granted under a load bit" o = 2 & meets(shadowof(nent[o], NSRC), SHMAX);
        cover "three-source entry granted in the cycle its three sources wake" allwoken[o];
        cover "three-source entry granted under two load bits" o = 3 & shadowof(nent[o], NSRC) = SHMAX;
        cover "corrected FP grant on its third source" !isload(o) & ent[o][2].fix;
        cover "FP entry granted in its kill cycle" kill[o] & !isload(o);
        cover "load granted in its kill cycle" kill[o] & isload(o);
      endif;
    endif;
  endfor;

  -- An op that found an error in S + 2 is due for select in S + 4. It may
  -- miss that cycle only for a reason other than the error: a cancel, a kill,
  -- a load port condition or an older entry.
  for o: op_t do
    if !isundefined(fixage[o]) then
      if fixage[o] = 2 & sel[part[o]] != o & !closed[o] then
        cover "corrected op delayed by another cause" true;
        undefine fixage[o];
      endif;
    endif;
  endfor;

  -- PIPELINE STAGES
  for i: part_t do
    undefine nbus[i];
    nbus[i].v := false;
    exslot[i] := false;
  endfor;
  wrslot := false;

  -- The watchdog counts only cycles with nothing in flight. A cycle in which
  -- rename or the LSU holds back counts as progress, so it fires only on paths
  -- where the cluster alone stops moving.
  progress := ev != 0 | d != 0 | accept[0] != NONE | accept[1] != NONE;
  for o: op_t do
    if (phase[o] = PRE & !kill[o]) | fill[o] = FWAIT | orec[o].pos != IDLE then progress := true; endif;
  endfor;
  loads := fixload;
  fixloads := 0;

  for o: op_t do
    if kill[o] then
      if orec[o].pos = A2 | orec[o].pos = A3 | orec[o].pos = A4 then
        slot[orec[o].slot] := NONE;
      endif;
      squash(o);

    -- The port's registered kill of the select cycle drops a killed grant
    -- before it reads or reserves anything.
    elsif orec[o].pos = RR & orec[o].late then
      squash(o);

    elsif orec[o].pos != IDLE then
      switch orec[o].pos

      case RR:
        cover "load cancel squashes an FP grant in RR" !isload(o) & meets(orec[o].sh, cancel);
        for s := 0 to nsrc(o) - 1 do rec[o].rd[s] := arrayread(orfok, src[o][s]); endfor;
        undefine rec[o].late;
        if meets(orec[o].sh, cancel) then
          squash(o);
        else
          rec[o].sh := strip(orec[o].sh, confirm);
          if orec[o].fix then
            rec[o].pos := RC;
          else
            assert !exslot[part[o]] "port used twice in one cycle";
            exslot[part[o]] := true;
            if isload(o) then rec[o].pos := AG; else rec[o].pos := E1; endif;
          endif;
        endif;

      -- The operand mux picks R1, R2 or the corrected word as EX1 would, and
      -- the single-bit syndrome is dropped.
      case RC:
        rec[o].val := true;
        for s := 0 to nsrc(o) - 1 do
          assert !bypassed(orec, o, s) "corrected op takes a bypass in RC";
          if !operand(orec, o, s, corrected(orec[o].rd[s])) then rec[o].val := false; endif;
        endfor;
        rec[o].err := 0;
        undefine rec[o].rd;
        if meets(orec[o].sh, cancel) then
          squash(o);
        else
          rec[o].sh := strip(orec[o].sh, confirm);
          assert !exslot[part[o]] "port used twice in one cycle";
          exslot[part[o]] := true;
          if isload(o) then rec[o].pos := AG; else rec[o].pos := E1; endif;
        endif;

      -- FP PORT
      -- Every bit the op inherited resolves by this cycle.
      case E1:
        if orec[o].fix then
          if !isundefined(fixage[o]) then
            assert fixage[o] = LATE "corrected op executes five cycles after its first EX1";
            undefine fixage[o];
          endif;
        else
          rec[o].val := true;
          for s := 0 to nsrc(o) - 1 do
            if !operand(orec, o, s, orec[o].rd[s]) then rec[o].val := false; endif;
          endfor;
          rec[o].err := singlebit(orec, o);
          undefine rec[o].rd;
        endif;
        if meets(orec[o].sh, cancel) then
          cover "load cancel squashes an FP op in EX1" true;
          squash(o);
        else
          rec[o].sh := strip(orec[o].sh, confirm);
          rec[o].pos := E2;
        endif;

      -- A single-bit error reverts only this op, with the fix bit of each
      -- flipped source. Otherwise the op broadcasts, after its check and with
      -- no read epoch.
      case E2:
        if orec[o].err != 0 then
          assert !orec[o].fix "corrected op raised a single-bit replay";
          for s := 0 to nsrc(o) - 1 do
            if (orec[o].err & (1 << s)) != 0 then ent[o][s].fix := true; endif;
          endfor;
          cover "error on two sources of one FP op" orec[o].err != 1 & orec[o].err != 2 & orec[o].err != 4;
          fixage[o] := 1;
          issued[o] := false;
          droprec(o);
        else
          assert !nbus[FPP].v "port used twice in one cycle";
          nbus[FPP].v := true;
          nbus[FPP].tag := o;
          nbus[FPP].sh := orec[o].sh;
          undefine rec[o].err;
          rec[o].pos := E3;
        endif;

      case E3:
        rec[o].pos := E4;

      case E4:
        assert !wrslot "FP write slot used twice";
        wrslot := true;
        rec[o].pos := R1;

      case R1:
        assert orec[o].sh = 0 "completion under an unresolved shadow";
        assert orec[o].val "completion with a wrong operand";
        assert phase[o] = ENTRY "completion twice";
        cover "three-source op completes on the corrected path" o = 3 & orec[o].fix;
        phase[o] := DONE;
        progress := true;
        rfok[o] := true;
        clearentry(o);
        rec[o].pos := R2;

      case R2, A5, F4:
        droprec(o);

      -- LOAD
      case AG:
        if orec[o].fix then
          if !isundefined(fixage[o]) then
            assert fixage[o] = LATE "corrected op executes five cycles after its first EX1";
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
            rec[o].val := operand(orec, o, 0, orec[o].rd[0]);
            rec[o].err := singlebit(orec, o);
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
        else
          -- Only a slot free at the start of the cycle can be taken.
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
          nbus[part[o]].v := true;
          nbus[part[o]].tag := o;
          nbus[part[o]].sh := slotbit(b);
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
      assert !nbus[q].v "fill notice and load broadcast on one bus";
      fill[p] := FNONE;
      undefine fport[p];
      undefine rec[p];
      rec[p].pos := F1;
      rec[p].sh := 0;
      rec[p].val := true;
      nbus[q].v := true;
      nbus[q].tag := p;
      nbus[q].sh := 0;
    endif;
  endfor;

  -- ISSUE
  -- The grant carries the entry's shadow, so an FP op woken by a load holds
  -- the load's bit until it resolves.
  for i: part_t do
    fixonly[i] := false;
    if sel[i] != NONE then
      p := sel[i];
      assert rec[p].pos = IDLE "grant of an op with a record in flight";
      issued[p] := true;
      undefine rec[p];
      rec[p].fix := fixentry(p);
      rec[p].late := kill[p];
      fixonly[i] := rec[p].fix;
      rec[p].sh := shadowof(nent[p], nsrc(p));
      rec[p].pos := RR;
      if isload(p) then
        loads := loads + 1;
        if rec[p].fix then fixloads := fixloads + 1; endif;
      endif;
    endif;
  endfor;

  -- ENTRY AND REGISTER STATUS WRITE
  for o: op_t do
    if phase[o] = ENTRY then
      if revert[o] then issued[o] := false; endif;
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
  -- Every source, the third included, takes the register status as it will
  -- be at the end of the cycle, and a producer in the same group leaves it
  -- waiting.
  for o: op_t do
    if o >= ndisp & o < ndisp + d & phase[o] = PRE & !kill[o] then
      phase[o] := ENTRY;
      issued[o] := false;
      undefine ent[o];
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
            exists i: part_t do nbus[i].v & nbus[i].tag = p endexists;
          cover "third source woken in its dispatch cycle" s = 2 & nrs[p].rdy & !ors[p].rdy;
          cover "dispatch in the cycle of a cancel on its source" ors[p].rdy & meets(ors[p].sh, cancel);
          copystatus(ent[o][s], nrs[p]);
        endif;
      endfor;
    endif;
  endfor;
  ndisp := ndisp + d;

  -- KILL
  if ev >= 1 & ev < FLUSH then
    killpt := ev;
    for o: op_t do
      if kill[o] then
        phase[o] := KILLED;
        clearentry(o);
        if isload(o) then undefine fport[o]; endif;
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
  selh[2] := selh[1];
  selh[1] := selh[0];
  selh[0] := loads;
  fixload := fixloads;
  swap := !swap;
  fold();
  if finished() then settle(); endif;
end;

-- RULES
-- A branch kill is taken at L1 (killing L1, F and T), and a full flush anywhere.
ruleset d: 0..DMAX; ev: 0..FLUSH do
  rule "clock"
    !finished() & outcomes_known() & (d = 0 | ndisp + d <= killpt)
    & (ev = 0 | (ev = 1 & killpt = NONE & !flushed) | (ev = FLUSH & !flushed))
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
    fill[o] = FWAIT & !exists f: 0..1 do f != o & fill[f] = FVALID & fport[f] = q endexists
  ==>
  begin
    fill[o] := FVALID;
    fport[o] := q;
  end;
end;

-- A bit flips in X, Z or the result of a load.
ruleset r: reg_t do
  rule "register bit flip"
    flips > 0 & !flip[r] & (r >= EXT | (r < 2 & rfok[r]))
    & exists o: op_t do (phase[o] = PRE | phase[o] = ENTRY) & reads(o, r) endexists
  ==>
  begin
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
-- Shapes: 0 F reads L0 and T takes L1 as its third source; 1 L1 chases L0,
-- F reads L1 as its third source, and T takes F as its third source; 2 F
-- reads only X and Z, and T takes L0 as its third source. L1 shares AGU0
-- with L0 in shape 0 and runs on AGU1 in the others.
ruleset shape: 0..2 do
  startstate "graph"
  begin
    src[0][0] := EXT;  src[0][1] := NOSRC;  src[0][2] := NOSRC;
    src[1][0] := EXT;  src[1][1] := NOSRC;  src[1][2] := NOSRC;
    switch shape
      case 0:
        src[2][0] := EXT;   src[2][1] := 0;    src[2][2] := EXT2;
        src[3][0] := 2;     src[3][1] := 0;    src[3][2] := 1;
      case 1:
        src[1][0] := 0;
        src[2][0] := EXT2;  src[2][1] := EXT;  src[2][2] := 1;
        src[3][0] := 0;     src[3][1] := 1;    src[3][2] := 2;
      case 2:
        src[2][0] := EXT;   src[2][1] := EXT2; src[2][2] := EXT;
        src[3][0] := 1;     src[3][1] := 2;    src[3][2] := 0;
    endswitch;
    part[0] := 0;
    if shape = 0 then part[1] := 0; else part[1] := 1; endif;
    part[2] := FPP;
    part[3] := FPP;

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
    for i: part_t do undefine bus[i]; bus[i].v := false; endfor;
    for i := 0 to TRACK - 1 do slot[i] := NONE; endfor;
    for i := 0 to 2 do selh[i] := 0; endfor;
    fixload := 0;
    for i: part_t do fixonly[i] := false; endfor;
    swap := false;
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
        forall s: src_t do
          (s < nsrc(o) & producer(o, s)) ->
            (phase[src[o][s]] = DONE -> (ent[o][s].rdy & ent[o][s].sh = 0))
        endforall
    endforall;

function liveshadow(x: 0..SHMAX): boolean;
begin
  for i := 0 to TRACK - 1 do
    if meets(x, slotbit(i)) & slot[i] = NONE then return false; endif;
  endfor;
  return true;
end;

invariant "every shadow bit names an unresolved load"
  forall o: op_t do
    (phase[o] = ENTRY ->
       forall s: src_t do
         (s < nsrc(o) & producer(o, s)) -> (ent[o][s].rdy -> liveshadow(ent[o][s].sh))
       endforall)
    & ((phase[o] = ENTRY | phase[o] = OWNED) -> (rs[o].rdy -> liveshadow(rs[o].sh)))
    & (rec[o].pos != IDLE -> (phase[o] = KILLED | liveshadow(rec[o].sh)))
  endforall
  & forall i: part_t do
      bus[i].v -> (phase[bus[i].tag] = KILLED | liveshadow(bus[i].sh))
    endforall;

-- Every bit an FP op inherits is launched by the cycle before its select and
-- resolves three cycles later, by its EX1, so its broadcast in EX2 and every
-- record after EX1 carry none.
invariant "an FP op holds no shadow past EX1 and broadcasts none"
  forall o: op_t do
    (rec[o].pos = E2 | rec[o].pos = E3 | rec[o].pos = E4 | rec[o].pos = R1 | rec[o].pos = R2)
      -> rec[o].sh = 0
  endforall
  & (bus[FPP].v -> bus[FPP].sh = 0);

invariant "a corrected op carries no inherited bit before its EX1 or address cycle"
  forall o: op_t do
    (rec[o].pos = RR | rec[o].pos = RC | rec[o].pos = E1 | rec[o].pos = AG)
      -> (rec[o].fix -> rec[o].sh = 0)
  endforall;

-- A killed grant is dropped in RR, so it never reaches EX1, the LSU or a
-- completion, and a record of a killed op is always such a grant.
invariant "a killed op holds no record past RR"
  forall o: op_t do
    (phase[o] = KILLED -> (rec[o].pos = IDLE | (rec[o].pos = RR & rec[o].late)))
    & (rec[o].pos = RR -> (rec[o].late -> phase[o] = KILLED))
  endforall;
