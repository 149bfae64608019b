-- CONFIGURATION
const
  NOPS: 5;                 -- L0 L1 C G K in program order
  EXT: 5;                  -- register written outside the model, always ready
  NOSRC: 6;
  NONE: 5;
  TRACK: 2;                -- tracker slots
  SHMAX: 7;                -- one shadow bit per slot, and the read epoch
  EPOCH: 4;
  VMAX: 4;                 -- result versions per micro-op
  ADVMAX: 1;               -- misses or forwarding replays per load
  ERRMAX: 1;               -- single-bit errors per run

type
  op_t: 0..NOPS-1;
  state_t: enum { PRE, WAIT, ISSUED, SENT, OWNED, NOTICED, DONE, KILLED };
  outcome_t: enum { HIT, MISS, FWD };
  lsu_t: enum { LIDLE, LBUSY, LFILL, LDATA };

  source_t: record
    rdy: boolean;
    sh: 0..SHMAX;
    ver: 0..VMAX;          -- version of the broadcast that woke it
  end;

  msg_t: record
    v: boolean;
    k: outcome_t;
  end;

-- STATE
var
  src: array [op_t] of array [0..1] of 0..NOSRC;

  st: array [op_t] of state_t;
  ent: array [op_t] of array [0..1] of source_t;
  ish: array [op_t] of 0..SHMAX;             -- shadow taken at issue
  iver: array [op_t] of array [0..1] of 0..VMAX;
  slotof: array [op_t] of 0..TRACK-1;
  ver: array [op_t] of 0..VMAX;              -- last version broadcast
  final: array [op_t] of 0..VMAX;            -- version it completed with
  rs: array [op_t] of source_t;
  slot: array [0..TRACK-1] of 0..NONE;
  adv: array [op_t] of 0..ADVMAX;

  fix: array [op_t] of boolean;              -- entry takes the corrected path
  erring: array [op_t] of boolean;           -- issued with a flipped operand
  launched: array [op_t] of boolean;         -- late launch of a corrected ALU op done
  errs: 0..ERRMAX;

  -- channels, one message deep
  req: array [op_t] of boolean;              -- AGU to LSU
  outcome: array [op_t] of msg_t;            -- LSU to replay unit
  notice: array [op_t] of boolean;           -- LSU to scheduler
  fdata: array [op_t] of boolean;            -- LSU to register file
  lsu: array [op_t] of lsu_t;

  killpt: 0..NOPS;
  flushed: boolean;
  calm: boolean;                             -- no kill or flush from here on

-- HELPERS
function isload(o: op_t): boolean;
begin
  return o < 2;
end;

function nsrc(o: op_t): 1..2;
begin
  if isload(o) then return 1; else return 2; endif;
end;

function producer(o: op_t; s: 0..1): boolean;
begin
  return src[o][s] < NOPS;
end;

function live(o: op_t): boolean;
begin
  return st[o] != KILLED & st[o] != PRE;
end;

function finished(): boolean;
begin
  for o: op_t do
    if st[o] != DONE & st[o] != KILLED then return false; endif;
  endfor;
  return true;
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

function ready(o: op_t): boolean;
begin
  for s := 0 to nsrc(o) - 1 do
    if !ent[o][s].rdy then return false; endif;
  endfor;
  return true;
end;

-- BROADCAST, CONFIRM, CANCEL
-- Each reaches every holder in the same cycle, so each is one atomic step.
procedure wakeup(p: op_t; x: 0..SHMAX);
begin
  assert ver[p] < VMAX "version counter overflow";
  ver[p] := ver[p] + 1;
  for o: op_t do
    if st[o] = WAIT | st[o] = ISSUED then
      for s := 0 to nsrc(o) - 1 do
        if src[o][s] = p then
          ent[o][s].rdy := true;
          ent[o][s].sh := x;
          ent[o][s].ver := ver[p];
        endif;
      endfor;
    endif;
  endfor;
  rs[p].rdy := true;
  rs[p].sh := x;
  rs[p].ver := ver[p];
end;

procedure confirm(c: 0..SHMAX);
var m: 0..SHMAX;
begin
  m := SHMAX - c;
  for o: op_t do
    if st[o] = WAIT | st[o] = ISSUED | st[o] = SENT then
      for s := 0 to nsrc(o) - 1 do
        if ent[o][s].rdy then ent[o][s].sh := ent[o][s].sh & m; endif;
      endfor;
    endif;
    if st[o] = ISSUED | st[o] = SENT then ish[o] := ish[o] & m; endif;
    if rs[o].rdy then rs[o].sh := rs[o].sh & m; endif;
  endfor;
end;

-- An op reverted here drops the error it may have seen, as a squashed record
-- reports none.
procedure cancel(m: 0..SHMAX);
begin
  for o: op_t do
    if st[o] = ISSUED then
      if (ish[o] & m) != 0 then
        cover "cancel reverts an issued grandchild" o = 3 & src[3][0] = 2;
        st[o] := WAIT;
        erring[o] := false;
        launched[o] := false;
        undefine ish[o];
        undefine iver[o];
      endif;
    endif;
    if st[o] = WAIT | st[o] = ISSUED | st[o] = SENT then
      for s := 0 to nsrc(o) - 1 do
        if ent[o][s].rdy then
          if (ent[o][s].sh & m) != 0 then
            ent[o][s].rdy := false;
            undefine ent[o][s].sh;
            undefine ent[o][s].ver;
          endif;
        endif;
      endfor;
    endif;
    if rs[o].rdy then
      if (rs[o].sh & m) != 0 then
        rs[o].rdy := false;
        undefine rs[o].sh;
        undefine rs[o].ver;
      endif;
    endif;
  endfor;
end;

procedure complete(o: op_t);
begin
  assert st[o] != DONE "completion twice";
  assert st[o] != KILLED "completion after kill";
  for s := 0 to nsrc(o) - 1 do
    if producer(o, s) then
      assert st[src[o][s]] = DONE "operand before its producer completed";
      assert iver[o][s] = final[src[o][s]] "completion with a wrong operand";
    endif;
  endfor;
  st[o] := DONE;
  final[o] := ver[o];
  fix[o] := false;
  launched[o] := false;
  undefine ent[o];
  undefine ish[o];
  undefine iver[o];
end;

procedure freeslot(o: op_t);
begin
  slot[slotof[o]] := NONE;
  undefine slotof[o];
end;

procedure takeissue(o: op_t);
begin
  st[o] := ISSUED;
  ish[o] := entryshadow(o);
  for s := 0 to nsrc(o) - 1 do
    if producer(o, s) then iver[o][s] := ent[o][s].ver; endif;
  endfor;
end;

-- SCHEDULER
ruleset o: op_t do
  rule "dispatch"
    st[o] = PRE & o < killpt & !flushed
    & forall q: op_t do q < o -> st[q] != PRE endforall
  ==>
  begin
    st[o] := WAIT;
    undefine ent[o];
    for s := 0 to nsrc(o) - 1 do
      if !producer(o, s) then
        ent[o][s].rdy := true;
        ent[o][s].sh := 0;
        ent[o][s].ver := 0;
      elsif rs[src[o][s]].rdy then
        ent[o][s] := rs[src[o][s]];
      else
        ent[o][s].rdy := false;
      endif;
    endfor;
  end;
end;

-- ISSUE AND THE CORRECTED PATH
-- A plain op may read a flipped word. Only that op's broadcast needs the read
-- epoch here, because a consumer completes only after its producer, whose
-- epoch is confirmed by then. A corrected op never sees the error and an ALU
-- op launches its tag later, with the shadow it holds then.
ruleset o: op_t; flipped: boolean do
  rule "issue"
    st[o] = WAIT & ready(o) & (flipped -> (errs > 0 & !fix[o]))
  ==>
  begin
    takeissue(o);
    erring[o] := flipped;
    if flipped then errs := errs - 1; endif;
    if !isload(o) & !fix[o] then
      launched[o] := true;
      if flipped then wakeup(o, ish[o] | EPOCH); else wakeup(o, ish[o]); endif;
    endif;
  end;
end;

ruleset o: op_t do
  rule "late launch"
    !isload(o) & st[o] = ISSUED & fix[o] & !launched[o]
  ==>
  begin
    launched[o] := true;
    wakeup(o, ish[o]);
  end;

  -- The error is reported once every inherited bit has resolved. An ALU op
  -- cancels its read epoch, and the op returns to waiting with its fix bit.
  rule "error report"
    st[o] = ISSUED & erring[o] & ish[o] = 0
  ==>
  begin
    if !isload(o) then cancel(EPOCH); endif;
    cover "error report reverts an issued consumer"
      exists q: op_t do q != o & st[q] = WAIT & (src[q][0] = o | src[q][1] = o) endexists;
    st[o] := WAIT;
    erring[o] := false;
    launched[o] := false;
    fix[o] := true;
    undefine ish[o];
    undefine iver[o];
  end;

  -- The AGU sends the address once every inherited bit has resolved, takes a
  -- tracker slot and broadcasts with that slot's bit.
  rule "agu send"
    isload(o) & st[o] = ISSUED & ish[o] = 0 & !erring[o]
    & (producer(o, 0) -> st[src[o][0]] = DONE)
  ==>
  var b: 0..TRACK;
  begin
    b := TRACK;
    for i := 0 to TRACK - 1 do
      if slot[i] = NONE & b = TRACK then b := i; endif;
    endfor;
    if b = TRACK then error "tracker over-subscribed"; endif;
    if req[o] then error "second request while one is outstanding"; endif;
    slot[b] := o;
    slotof[o] := b;
    st[o] := SENT;
    req[o] := true;
    wakeup(o, 1 << b);
  end;

  rule "execute"
    !isload(o) & st[o] = ISSUED & ish[o] = 0 & !erring[o] & launched[o]
    & forall s: 0..1 do producer(o, s) -> st[src[o][s]] = DONE endforall
  ==>
  begin
    cover "corrected op completes" fix[o];
    complete(o);
  end;
end;

-- LSU
ruleset o: 0..1; k: outcome_t do
  rule "lsu takes request"
    req[o] & (k = HIT | adv[o] < ADVMAX)
  ==>
  begin
    req[o] := false;
    if st[o] = KILLED then
      error "request for a killed load";
    elsif lsu[o] != LIDLE | outcome[o].v then
      error "request reaches a busy LSU";
    else
      outcome[o].v := true;
      outcome[o].k := k;
      if k != HIT then adv[o] := adv[o] + 1; endif;
      if k = MISS then lsu[o] := LFILL; else lsu[o] := LIDLE; endif;
    endif;
  end;
end;

ruleset o: 0..1 do
  rule "lsu sends fill notice"
    lsu[o] = LFILL & st[o] != KILLED
  ==>
  begin
    if notice[o] then error "second fill notice in flight"; endif;
    notice[o] := true;
    lsu[o] := LDATA;
  end;

  -- Data follows the notice two cycles later, after the miss has been cancelled.
  rule "lsu sends fill data"
    lsu[o] = LDATA & !notice[o] & !outcome[o].v & st[o] != KILLED
  ==>
  begin
    if fdata[o] then error "second fill data in flight"; endif;
    fdata[o] := true;
    lsu[o] := LIDLE;
  end;

  -- REPLAY UNIT
  rule "replay takes outcome"
    outcome[o].v
  ==>
  var b: 0..TRACK-1;
  begin
    outcome[o].v := false;
    if st[o] = KILLED then
      cover "outcome of a killed load ignored" true;
      undefine outcome[o].k;
    elsif (st[o] = SENT | (st[o] = NOTICED & outcome[o].k = MISS)) & !isundefined(slotof[o]) then
      b := slotof[o];
      if slot[b] != o then error "outcome for a slot owned by another load"; endif;
      freeslot(o);
      switch outcome[o].k
        case HIT:
          confirm(1 << b);
          complete(o);
        case MISS:
          cancel(1 << b);
          if st[o] = SENT then
            st[o] := OWNED;
            undefine ent[o];
            undefine ish[o];
          endif;
        case FWD:
          cover "forwarding replay reverts the load" true;
          cancel(1 << b);
          st[o] := WAIT;
          undefine ish[o];
          undefine iver[o];
      endswitch;
      undefine outcome[o].k;
    else
      error "outcome in an unexpected state";
    endif;
  end;

  -- The notice can arrive in the cycle of its own load's cancel, so it may
  -- find the load still waiting for the replay unit to take the miss.
  rule "scheduler takes fill notice"
    notice[o]
  ==>
  begin
    notice[o] := false;
    if st[o] = KILLED then
      error "fill notice for a killed load";
    elsif st[o] = OWNED | (st[o] = SENT & outcome[o].v & outcome[o].k = MISS) then
      cover "fill notice ahead of its own load's cancel" st[o] = SENT;
      st[o] := NOTICED;
      wakeup(o, 0);
    else
      error "fill notice in an unexpected state";
    endif;
  end;

  rule "register file takes fill data"
    fdata[o]
  ==>
  begin
    fdata[o] := false;
    if st[o] = KILLED then
      error "fill data for a killed load";
    elsif st[o] = NOTICED & !outcome[o].v then
      complete(o);
    else
      error "fill data in an unexpected state";
    endif;
  end;
end;

-- BRANCH KILL AND FULL FLUSH
-- The kill reaches every stage and the LSU in its own cycle. Messages of that
-- cycle are squashed by their branch mask, and the LSU sends nothing for the
-- load afterwards. An outcome comes back by pipeline position and is ignored.
procedure squash(o: op_t);
begin
  cover "kill with a fill message in flight" notice[o] | fdata[o];
  if isload(o) & !isundefined(slotof[o]) then freeslot(o); endif;
  st[o] := KILLED;
  fix[o] := false;
  erring[o] := false;
  launched[o] := false;
  undefine ent[o];
  undefine ish[o];
  undefine iver[o];
  rs[o].rdy := true;
  rs[o].sh := 0;
  rs[o].ver := 0;
  req[o] := false;
  notice[o] := false;
  fdata[o] := false;
end;

ruleset k: 1..NOPS-1 do
  rule "branch kill"
    killpt = NONE & !flushed & !calm
  ==>
  begin
    killpt := k;
    for o: op_t do
      if o >= k & st[o] != DONE then squash(o); endif;
    endfor;
  end;
end;

rule "full flush"
  !flushed & !calm
==>
begin
  flushed := true;
  for o: op_t do
    if st[o] != DONE then squash(o); endif;
  endfor;
end;

-- The environment may stop killing and flushing at any point. Without that
-- choice a flush is always one step away and ends the run, so neither the
-- liveness property nor the deadlock check could fail.
rule "kills and flushes stop"
  !calm & !finished()
==>
begin
  calm := true;
end;

-- Finished runs stay put, so any other state without a successor is a deadlock.
rule "finished"
  finished()
==>
begin
end;

-- START STATES
-- Shapes as in the pipeline model.
ruleset shape: 0..3 do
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
        src[2][0] := 0;  src[2][1] := EXT;
        src[3][0] := 2;  src[3][1] := 1;
        src[4][0] := 3;  src[4][1] := 2;
      case 3:
        src[2][0] := 0;  src[2][1] := EXT;
        src[3][0] := 1;  src[3][1] := EXT;
        src[4][0] := 2;  src[4][1] := 3;
    endswitch;
    for o: op_t do
      st[o] := PRE;
      undefine ent[o];
      undefine ish[o];
      undefine iver[o];
      undefine slotof[o];
      ver[o] := 0;
      undefine final[o];
      rs[o].rdy := false;
      undefine rs[o].sh;
      undefine rs[o].ver;
      adv[o] := 0;
      req[o] := false;
      outcome[o].v := false;
      undefine outcome[o].k;
      notice[o] := false;
      fdata[o] := false;
      lsu[o] := LIDLE;
      fix[o] := false;
      erring[o] := false;
      launched[o] := false;
    endfor;
    errs := ERRMAX;
    for i := 0 to TRACK - 1 do slot[i] := NONE; endfor;
    killpt := NONE;
    flushed := false;
    calm := false;
  end;
end;

-- INVARIANTS
invariant "tracker slot held exactly while its load awaits the outcome"
  forall i: 0..TRACK-1 do
    slot[i] != NONE -> ((st[slot[i]] = SENT | st[slot[i]] = NOTICED) & slotof[slot[i]] = i)
  endforall
  & forall o: 0..1 do
      st[o] = SENT -> (!isundefined(slotof[o]) & slot[slotof[o]] = o)
    endforall;

invariant "no lost wakeup"
  forall o: op_t do
    (st[o] = WAIT | st[o] = ISSUED | st[o] = SENT) ->
      forall s: 0..1 do
        (s < nsrc(o) & producer(o, s)) ->
          (st[src[o][s]] = DONE ->
             (ent[o][s].rdy & ent[o][s].sh = 0 & ent[o][s].ver = final[src[o][s]]))
      endforall
  endforall
  & forall p: op_t do
      st[p] = DONE -> (rs[p].rdy & rs[p].sh = 0)
    endforall;

invariant "every shadow bit names a held slot"
  forall o: op_t do
    ((st[o] = WAIT | st[o] = ISSUED | st[o] = SENT) ->
       forall s: 0..1 do
         (s < nsrc(o) & ent[o][s].rdy) ->
           forall i: 0..TRACK-1 do
             ((ent[o][s].sh & (1 << i)) != 0) -> slot[i] != NONE
           endforall
       endforall)
    & (live(o) & rs[o].rdy ->
         forall i: 0..TRACK-1 do ((rs[o].sh & (1 << i)) != 0) -> slot[i] != NONE endforall)
  endforall;

invariant "read epoch held only while its erring op is issued"
  forall o: op_t do
    (((st[o] = WAIT | st[o] = ISSUED | st[o] = SENT) ->
        forall s: 0..1 do
          (s < nsrc(o) & ent[o][s].rdy) -> (ent[o][s].sh & EPOCH) = 0
        endforall)
     & (live(o) & rs[o].rdy -> (rs[o].sh & EPOCH) = 0))
  endforall
  | exists q: op_t do st[q] = ISSUED & erring[q] & !isload(q) endexists;

-- An op reports its error only once its inherited bits have resolved, and
-- those sources then stay final, so a corrected op inherits no bit.
invariant "a corrected op carries no inherited bit"
  forall o: op_t do
    (fix[o] & (st[o] = ISSUED | st[o] = SENT)) -> ish[o] = 0
  endforall;

liveness "every micro-op completes or is flushed"
  finished();
