const
  NCMD: 2;        -- commands, one a bank
  NTAGS: 3;
  NSLOTS: 2;      -- slots a buffer, K and V alike
  MAXBLK: 2;      -- blocks of the longer command, the other has one
  NROWS: 2;       -- rows of a K or V block
  NOROWS: 2;      -- O rows of a command
  NPBUF: 2;       -- weight buffers between qk and pv
  FAULTS_MAX: 2;  -- fault responses per run, one in runs with an abort or a reset
  NBLK: NCMD * MAXBLK;
  NENT: 2 * NBLK;
  SEQ_MAX: 2 + 2 * MAXBLK * NROWS + NOROWS;

  -- REJECTED RULES, 1 selects the alternative
  ALT_FENCE_SENT: 0;        -- the fence lifts once the older writes are sent
  ALT_FENCE_INTERLEAVE: 0;  -- a fenced command's first K slot goes ahead of the older last V slot
  ALT_TAG_EARLY: 0;         -- a tag is free again in the cycle of its response
  ALT_NO_IDLE_WAIT: 0;      -- requests start right after reset
  ALT_FAULT_FIRST: 0;       -- the fault record keeps the first fault response
  ALT_FLUSH_EARLY: 0;       -- an abort flushes without waiting for quiet
  ALT_REPORT_EARLY: 0;      -- a report waits for out only, not for the bank's responses

type
  Cmd: 0..NCMD-1;
  CmdNext: 0..NCMD;
  Tag: 0..NTAGS-1;
  Blk: 0..NBLK-1;
  BlkNext: 0..NBLK;
  BlkCount: 1..MAXBLK;
  Ent: 0..NENT-1;
  EntNext: 0..NENT;
  Rows: 0..NROWS;
  ORows: 0..NOROWS;
  Seq: 0..SEQ_MAX;
  FaultCount: 0..FAULTS_MAX;
  Mode: enum { PLAIN, ABORT, RESET };
  Stream: enum { DESC, Q, K, V, O };
  DescState: enum { NONE, WAIT, SENT, PASS, DFAULT };
  QState: enum { QNONE, QOUT, QDONE };
  Abort: enum { RUNNING, DRAIN, REPORTING };

  Program: record
    fence: array [Cmd] of boolean;
    nblk: array [Cmd] of BlkCount;
    mode: Mode;                 -- one abort or one reset a run, or neither
  end;

  AllocEntry: record
    key: boolean;               -- K slot, else V slot
    blk: Blk;
  end;

  Slot: record
    live: boolean;              -- reserved and not yet released
    req: Rows;                  -- rows requested
    arr: Rows;                  -- rows arrived
    closed: boolean;
  end;

  TagEntry: record
    busy: boolean;
    cmd: Cmd;
    stream: Stream;
    seq: Seq;                   -- request order in the command, stands for the address
    ent: Ent;                   -- slot of a K or V row
  end;

  FaultRecord: record
    valid: boolean;
    stream: Stream;
    seq: Seq;
  end;

  LsuEntry: record
    busy: boolean;
    old: boolean;               -- taken before the last reset
    closing: boolean;           -- response on the port
    cmd: Cmd;
    stream: Stream;
    seq: Seq;
  end;

var
  prog: Program;
  alist: array [Ent] of AllocEntry;
  alen: EntNext;
  kent: array [Blk] of Ent;        -- slot entry of each block's K and V
  vent: array [Blk] of Ent;

  -- COMMAND UNIT
  desc: array [Cmd] of DescState;
  out_done: array [Cmd] of boolean;
  next_rep: CmdNext;
  abort_state: Abort;

  -- WALKER
  q: array [Cmd] of QState;
  wpos: EntNext;
  wopen: boolean;               -- slot at wpos reserved and open

  -- BUFFERS AND CONSUMERS
  slot: array [Ent] of Slot;
  qk_pos: BlkNext;
  pv_pos: BlkNext;
  obank: array [Cmd] of boolean;  -- pv done with the command's last block
  out_pos: CmdNext;
  out_writing: boolean;
  out_rows: ORows;

  -- MEMORY UNIT
  tags: array [Tag] of TagEntry;
  rec: array [Cmd] of FaultRecord;
  read_stop: array [Cmd] of boolean;
  stop_all: boolean;
  wait_idle: boolean;

  -- LSU
  lsu: array [Tag] of LsuEntry;

  -- CHECKER STATE
  seq: array [Cmd] of Seq;         -- requests granted
  fseen: array [Cmd] of boolean;
  fmin: array [Cmd] of Seq;        -- oldest faulted request
  rfault: array [Cmd] of boolean;  -- a read faulted
  owr: array [Cmd] of ORows;       -- O writes granted
  faults_left: FaultCount;
  reset_left: boolean;
  abort_left: boolean;

-- HELPERS

function blk_cmd(k: Blk): Cmd;
begin
  return k / MAXBLK;
end;

function blk_used(k: Blk): boolean;
begin
  return k % MAXBLK < prog.nblk[blk_cmd(k)];
end;

function blk_last(k: Blk): boolean;
begin
  return k % MAXBLK = prog.nblk[blk_cmd(k)] - 1;
end;

function fenced(c: Cmd): boolean;
begin
  return c > 0 & prog.fence[c];
end;

-- Slot order K0, K1, V0, K2, V1, ... across commands, except that a fenced command starts
-- after the older command's last V slot.
procedure build_list();
  var n: EntNext;
  var prev: Blk;
  var have: boolean;
begin
  undefine alist;
  n := 0;
  have := false;
  for c: Cmd do
    if fenced(c) & ALT_FENCE_INTERLEAVE = 0 & have then
      alist[n].key := false;
      alist[n].blk := prev;
      n := n + 1;
      have := false;
    endif;
    for k: Blk do
      if blk_cmd(k) = c & blk_used(k) then
        alist[n].key := true;
        alist[n].blk := k;
        n := n + 1;
        if have then
          alist[n].key := false;
          alist[n].blk := prev;
          n := n + 1;
        endif;
        prev := k;
        have := true;
      endif;
    endfor;
  endfor;
  if have then
    alist[n].key := false;
    alist[n].blk := prev;
    n := n + 1;
  endif;
  alen := n;

  undefine kent;
  undefine vent;
  for i: Ent do
    if i < alen then
      if alist[i].key then
        kent[alist[i].blk] := i;
      else
        vent[alist[i].blk] := i;
      endif;
    endif;
  endfor;
end;

function slot_ready(e: Ent): boolean;
begin
  return slot[e].live & slot[e].closed & slot[e].arr = slot[e].req;
end;

function live_slots(key: boolean): EntNext;
  var n: EntNext;
begin
  n := 0;
  for i: Ent do
    if slot[i].live then
      if alist[i].key = key then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

function bank_busy(c: Cmd): boolean;
begin
  return exists t: Tag do tags[t].busy & tags[t].cmd = c endexists;
end;

function quiet(): boolean;
begin
  return forall t: Tag do !tags[t].busy endforall;
end;

function lsu_idle(): boolean;
begin
  return forall t: Tag do !lsu[t].busy endforall;
end;

function launched(c: Cmd): boolean;
begin
  return desc[c] = PASS & (c = 0 | desc[0] = PASS | desc[0] = DFAULT);
end;

-- The older command no longer holds back a fenced one.
function older_clear(c: Cmd): boolean;
begin
  for p: Cmd do
    if p < c then
      if ALT_FENCE_SENT = 1 then
        if !(desc[p] = DFAULT | out_done[p]) then
          return false;
        endif;
      elsif next_rep <= p then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

function fence_ok(c: Cmd): boolean;
begin
  return !fenced(c) | older_clear(c);
end;

function can_grant(): boolean;
begin
  return !wait_idle & !stop_all & (exists t: Tag do !tags[t].busy endexists);
end;

-- A request is granted on the lowest free tag and goes to the LSU in the same step.
procedure grant(c: Cmd; s: Stream; e: Ent);
  var t: Tag;
  var found: boolean;
begin
  found := false;
  for u: Tag do
    if !found & !tags[u].busy then
      t := u;
      found := true;
    endif;
  endfor;
  assert found "grant with no free tag";

  if s = O then
    assert !rfault[c] "O row written after a read fault";
    owr[c] := owr[c] + 1;
  elsif s != DESC & fenced(c) then
    for p: Cmd do
      if p < c then
        assert desc[p] = DFAULT | out_done[p] "fenced read before an older write is sent";
        for u: Tag do
          assert !(tags[u].busy & tags[u].cmd = p & tags[u].stream = O)
            "fenced read before an older write has its response";
        endfor;
      endif;
    endfor;
  endif;

  tags[t].busy := true;
  tags[t].cmd := c;
  tags[t].stream := s;
  tags[t].seq := seq[c];
  if s = K | s = V then
    tags[t].ent := e;
  else
    undefine tags[t].ent;
  endif;
  seq[c] := seq[c] + 1;

  assert !lsu[t].busy "tag reused while outstanding";
  lsu[t].busy := true;
  lsu[t].old := false;
  lsu[t].closing := false;
  lsu[t].cmd := c;
  lsu[t].stream := s;
  lsu[t].seq := tags[t].seq;
end;

function blk_skipped(k: Blk): boolean;
begin
  return !blk_used(k) | desc[blk_cmd(k)] = DFAULT;
end;

-- Units pass over what a faulted descriptor or a short command leaves out, in the same step.
procedure advance();
begin
  for i: Ent do
    if wpos < alen & !wopen then
      if desc[blk_cmd(alist[wpos].blk)] = DFAULT then
        wpos := wpos + 1;
      endif;
    endif;
  endfor;
  for k: Blk do
    if qk_pos < NBLK then
      if blk_skipped(qk_pos) then
        qk_pos := qk_pos + 1;
      endif;
    endif;
    if pv_pos < qk_pos then
      if blk_skipped(pv_pos) then
        pv_pos := pv_pos + 1;
      endif;
    endif;
  endfor;
  for c: Cmd do
    if out_pos < NCMD then
      if !out_writing & desc[out_pos] = DFAULT then
        out_pos := out_pos + 1;
      endif;
    endif;
  endfor;
end;

procedure clear_cmd(c: Cmd);
begin
  desc[c] := NONE;
  out_done[c] := false;
  q[c] := QNONE;
  obank[c] := false;
  undefine rec[c];
  rec[c].valid := false;
  read_stop[c] := false;
end;

-- Control state that reset and the abort flush clear alike.
procedure clear_units();
begin
  for c: Cmd do
    clear_cmd(c);
  endfor;
  wpos := 0;
  wopen := false;
  for i: Ent do
    undefine slot[i];
    slot[i].live := false;
  endfor;
  qk_pos := 0;
  pv_pos := 0;
  out_pos := 0;
  out_writing := false;
  undefine out_rows;
  for t: Tag do
    undefine tags[t];
    tags[t].busy := false;
  endfor;
  stop_all := false;
end;

-- Both commands are taken into their banks at once.
procedure take_commands();
begin
  for c: Cmd do
    desc[c] := WAIT;
    seq[c] := 0;
    fseen[c] := false;
    undefine fmin[c];
    rfault[c] := false;
    owr[c] := 0;
  endfor;
  next_rep := 0;
  abort_state := RUNNING;
end;

procedure init_run();
begin
  clear_units();
  take_commands();
  wait_idle := false;
  for t: Tag do
    undefine lsu[t];
    lsu[t].busy := false;
  endfor;
  if prog.mode = PLAIN then
    faults_left := FAULTS_MAX;
  else
    faults_left := 1;
  endif;
  reset_left := prog.mode = RESET;
  abort_left := prog.mode = ABORT;
end;

-- The report of command c, checked against what its requests saw.
procedure report(c: Cmd; aborted: boolean);
begin
  assert c = next_rep "report out of command order";
  if !aborted then
    assert !bank_busy(c) &
      !(exists t: Tag do lsu[t].busy & !lsu[t].old & lsu[t].cmd = c endexists)
      "report with a request of the command outstanding";
    if fseen[c] then
      assert rec[c].valid "FAULT request not reported";
      assert rec[c].seq = fmin[c] "reported fault is not the oldest";
    else
      assert !rec[c].valid "FAULT report without a fault";
    endif;
    if desc[c] = PASS & !rfault[c] then
      assert owr[c] = NOROWS "O rows missing from a command without a read fault";
    endif;
  endif;
  next_rep := next_rep + 1;
end;

-- START

ruleset f1: boolean; long0: boolean; m: Mode do
  startstate "program"
  begin
    prog.fence[0] := false;
    prog.fence[1] := f1;
    if long0 then
      prog.nblk[0] := MAXBLK;
      prog.nblk[1] := 1;
    else
      prog.nblk[0] := 1;
      prog.nblk[1] := MAXBLK;
    endif;
    prog.mode := m;
    build_list();
    init_run();
  end;
endruleset;

-- COMMAND UNIT

ruleset c: Cmd do
  rule "descriptor request"
    desc[c] = WAIT & abort_state = RUNNING & can_grant()
  ==>
  begin
    grant(c, DESC, 0);
    desc[c] := SENT;
  end;

  rule "report"
    c = next_rep & abort_state = RUNNING &
    (desc[c] = DFAULT | (desc[c] = PASS & out_done[c])) &
    (ALT_REPORT_EARLY = 1 | !bank_busy(c))
  ==>
  begin
    report(c, false);
  end;
endruleset;

rule "abort"
  abort_left & abort_state = RUNNING & next_rep < NCMD
==>
begin
  abort_left := false;
  stop_all := true;
  abort_state := DRAIN;
end;

rule "flush"
  abort_state = DRAIN & (ALT_FLUSH_EARLY = 1 | quiet())
==>
begin
  clear_units();
  stop_all := true;
  abort_state := REPORTING;
end;

rule "report aborted"
  abort_state = REPORTING & next_rep < NCMD
==>
begin
  report(next_rep, true);
end;

rule "abort done"
  abort_state = REPORTING & next_rep = NCMD
==>
begin
  stop_all := false;
  abort_state := RUNNING;
end;

-- WALKER

ruleset c: Cmd do
  rule "Q request"
    launched(c) & q[c] = QNONE & !read_stop[c] & fence_ok(c) & can_grant()
  ==>
  begin
    grant(c, Q, 0);
    q[c] := QOUT;
  end;

  rule "Q closed by the stop"
    launched(c) & q[c] = QNONE & read_stop[c]
  ==>
  begin
    q[c] := QDONE;
  end;
endruleset;

-- A slot is reserved in the step of its first row request, and closed in the step of its last.
rule "walker requests a row"
  wpos < alen & launched(blk_cmd(alist[wpos].blk)) &
  (wopen | live_slots(alist[wpos].key) < NSLOTS) &
  !read_stop[blk_cmd(alist[wpos].blk)] & fence_ok(blk_cmd(alist[wpos].blk)) &
  q[blk_cmd(alist[wpos].blk)] != QNONE & can_grant()
==>
begin
  if !wopen then
    slot[wpos].live := true;
    slot[wpos].req := 0;
    slot[wpos].arr := 0;
    slot[wpos].closed := false;
    wopen := true;
  endif;
  if alist[wpos].key then
    grant(blk_cmd(alist[wpos].blk), K, wpos);
  else
    grant(blk_cmd(alist[wpos].blk), V, wpos);
  endif;
  slot[wpos].req := slot[wpos].req + 1;
  if slot[wpos].req = NROWS then
    slot[wpos].closed := true;
    wopen := false;
    wpos := wpos + 1;
    advance();
  endif;
end;

-- A stopped command's open slot is closed with the rows requested so far, and every later
-- slot of the command is reserved and closed empty.
rule "walker closes a stopped slot"
  wpos < alen & read_stop[blk_cmd(alist[wpos].blk)] &
  (wopen | live_slots(alist[wpos].key) < NSLOTS)
==>
begin
  if !wopen then
    slot[wpos].live := true;
    slot[wpos].req := 0;
    slot[wpos].arr := 0;
  endif;
  slot[wpos].closed := true;
  wopen := false;
  wpos := wpos + 1;
  advance();
end;

-- CONSUMERS

rule "qk takes a block"
  qk_pos < NBLK & qk_pos - pv_pos < NPBUF & blk_used(qk_pos) &
  launched(blk_cmd(qk_pos)) & q[blk_cmd(qk_pos)] = QDONE & slot_ready(kent[qk_pos])
==>
  var e: Ent;
begin
  e := kent[qk_pos];
  undefine slot[e];
  slot[e].live := false;
  qk_pos := qk_pos + 1;
  advance();
end;

rule "pv takes a block"
  pv_pos < qk_pos & blk_used(pv_pos) & launched(blk_cmd(pv_pos)) & slot_ready(vent[pv_pos])
==>
  var e: Ent;
begin
  e := vent[pv_pos];
  undefine slot[e];
  slot[e].live := false;
  if blk_last(pv_pos) then
    obank[blk_cmd(pv_pos)] := true;
  endif;
  pv_pos := pv_pos + 1;
  advance();
end;

rule "out starts"
  out_pos < NCMD & !out_writing & obank[out_pos]
==>
  var c: Cmd;
begin
  c := out_pos;
  for t: Tag do
    assert !(tags[t].busy & tags[t].cmd = c & tags[t].stream != O)
      "out starts with a read of its command outstanding";
  endfor;
  if read_stop[c] then
    out_done[c] := true;
    out_pos := out_pos + 1;
  else
    out_writing := true;
    out_rows := 0;
  endif;
  advance();
end;

rule "out writes a row"
  out_writing & can_grant()
==>
  var c: Cmd;
begin
  c := out_pos;
  grant(c, O, 0);
  out_rows := out_rows + 1;
  if out_rows = NOROWS then
    out_writing := false;
    undefine out_rows;
    out_done[c] := true;
    out_pos := out_pos + 1;
  endif;
  advance();
end;

-- RESET

rule "reset"
  reset_left
==>
begin
  reset_left := false;
  for t: Tag do
    if lsu[t].busy then
      lsu[t].old := true;
    endif;
  endfor;
  clear_units();
  take_commands();
  wait_idle := ALT_NO_IDLE_WAIT = 0;
end;

rule "LSU idle seen"
  wait_idle & lsu_idle()
==>
begin
  wait_idle := false;
end;

-- LSU

ruleset t: Tag; f: boolean do
  rule "response"
    lsu[t].busy & !lsu[t].closing & (!f | faults_left > 0)
  ==>
    var c: Cmd;
    var s: Stream;
    var e: Ent;
  begin
    if f then
      faults_left := faults_left - 1;
    endif;

    -- dropped until the idle input is seen
    if !wait_idle then
      assert tags[t].busy "response on a free tag";
      assert !lsu[t].old "response of a request taken before reset";
      assert tags[t].cmd = lsu[t].cmd & tags[t].stream = lsu[t].stream &
        tags[t].seq = lsu[t].seq "response routed to another request";
      c := tags[t].cmd;
      s := tags[t].stream;
      assert next_rep <= c "response for a reported command";

      if f then
        if !fseen[c] | tags[t].seq < fmin[c] then
          fmin[c] := tags[t].seq;
        endif;
        fseen[c] := true;
        if s != O then
          rfault[c] := true;
          read_stop[c] := true;
        endif;
        if !rec[c].valid | (ALT_FAULT_FIRST = 0 & tags[t].seq < rec[c].seq) then
          rec[c].valid := true;
          rec[c].stream := s;
          rec[c].seq := tags[t].seq;
        endif;
      endif;

      if s = DESC then
        assert desc[c] = SENT "descriptor response not expected";
        if f then
          desc[c] := DFAULT;
        else
          desc[c] := PASS;
        endif;
      elsif s = Q then
        assert q[c] = QOUT "Q response not expected";
        q[c] := QDONE;
      elsif s = K | s = V then
        e := tags[t].ent;
        assert slot[e].live "row response for a released slot";
        assert slot[e].arr < slot[e].req "row response not expected";
        slot[e].arr := slot[e].arr + 1;
      endif;

      undefine tags[t];
      tags[t].busy := false;
    endif;

    -- The LSU holds the tag through the response cycle, so the alternative frees the tag
    -- in the engine while the LSU still holds it.
    if ALT_TAG_EARLY = 1 & !wait_idle then
      lsu[t].closing := true;
    else
      undefine lsu[t];
      lsu[t].busy := false;
    endif;
    advance();
  end;
endruleset;

ruleset t: Tag do
  rule "response cycle ends"
    lsu[t].busy & lsu[t].closing
  ==>
  begin
    undefine lsu[t];
    lsu[t].busy := false;
  end;
endruleset;

-- END OF A RUN

rule "run complete"
  next_rep = NCMD & abort_state = RUNNING & !wait_idle & quiet() & lsu_idle()
==>
begin
  assert !wopen & (forall i: Ent do !slot[i].live endforall) "slot left reserved";
  assert !out_writing "out left writing";
  init_run();
end;

-- INVARIANTS

invariant "busy tag known to the LSU"
  wait_idle | (forall t: Tag do tags[t].busy -> lsu[t].busy & !lsu[t].old endforall);

invariant "slot counts in range"
  live_slots(true) <= NSLOTS & live_slots(false) <= NSLOTS;
