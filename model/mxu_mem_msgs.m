const
  NOPS: 2;        -- memory ops in the program
  NROWS: 2;       -- rows per op
  NTAGS: 2;
  NTILES: 2;
  QDEPTH: 2;
  FAULTS_MAX: 2;  -- fault responses per program run

  -- REJECTED RULES, 1 selects the alternative
  ALT_EARLY_FLUSH_LIFTS: 0;    -- a flush before the trap lifts the freeze
  ALT_FLUSH_KEEPS_DECIDED: 0;  -- a flush leaves the decided op to issue
  ALT_NO_IDLE_WAIT: 0;         -- requests start right after reset
  ALT_TRAP_FIRST_FAULT: 0;     -- the trap names the first fault response
  ALT_TRAP_AT_DONE: 0;         -- the trap waits only for the faulted op

type
  OpId: 0..NOPS-1;
  Row: 0..NROWS-1;
  RowNext: 0..NROWS;
  Tag: 0..NTAGS-1;
  Tile: 0..NTILES-1;
  Bit: 0..1;
  Rank: 0..NOPS;
  FaultCount: 0..FAULTS_MAX;
  Kind: enum { LOAD, STORE };
  Phase: enum { UNSENT, QUEUED, ISSUED, DONE, FAULTED, REPLAY };
  Slot: 0..QDEPTH-1;
  Fill: 0..QDEPTH;
  Rows: array [Row] of Bit;

  OpDesc: record
    kind: Kind;
    tile: Tile;
  end;

  Entry: record
    op: OpId;
    start: Row;
  end;

  Context: record
    active: boolean;
    next: RowNext;                  -- next row to request
    back: array [Row] of boolean;   -- response seen
    fault: boolean;
    low: Row;                       -- lowest faulting row
    data: Rows;                     -- store buffer
    rank: Rank;                     -- issue order in this epoch
  end;

  TagEntry: record
    busy: boolean;
    op: OpId;
    row: Row;
  end;

  LsuEntry: record
    busy: boolean;
    write: boolean;
    op: OpId;                       -- names the memory region
    row: Row;
    data: Bit;
  end;

var
  prog: array [OpId] of OpDesc;

  -- CORE
  phase: array [OpId] of Phase;
  restart: array [OpId] of Row;
  core_rank: array [OpId] of Rank;
  core_issued: Rank;
  core_trap: boolean;               -- trap seen, flush owed

  -- MATRIX UNIT
  queue: array [Slot] of Entry;
  fill: Fill;
  decided: boolean;                 -- issue register holds an op
  dec: Entry;
  ctx: array [OpId] of Context;
  tags: array [Tag] of TagEntry;
  mxu_issued: Rank;
  freeze: boolean;
  trapped: boolean;                 -- trap pulsed, flush not yet seen
  rec_valid: boolean;
  rec_op: OpId;
  rec_rank: Rank;
  wait_idle: boolean;

  -- LOAD-STORE UNIT AND STORAGE
  lsu: array [Tag] of LsuEntry;
  mem: array [OpId] of Rows;
  tile: array [Tile] of Rows;

  -- CHECKER STATE
  faults_left: FaultCount;
  reset_left: boolean;
  ref_mem: array [OpId] of Rows;
  ref_tile: array [Tile] of Rows;
  fault_rows: array [OpId] of array [Row] of boolean;

-- HELPERS

procedure clear_ctx(o: OpId);
begin
  undefine ctx[o];
  ctx[o].active := false;
end;

procedure clear_mxu();
begin
  undefine queue;
  fill := 0;
  decided := false;
  undefine dec;
  for o: OpId do
    clear_ctx(o);
  endfor;
  for t: Tag do
    undefine tags[t];
    tags[t].busy := false;
  endfor;
  mxu_issued := 0;
  freeze := false;
  trapped := false;
  rec_valid := false;
  undefine rec_op;
  undefine rec_rank;
  wait_idle := false;
end;

procedure clear_core();
begin
  for o: OpId do
    phase[o] := UNSENT;
    for r: Row do
      fault_rows[o][r] := false;
    endfor;
  endfor;
  undefine restart;
  undefine core_rank;
  core_issued := 0;
  core_trap := false;
end;

procedure init_run();
begin
  clear_mxu();
  clear_core();
  for t: Tag do
    undefine lsu[t];
    lsu[t].busy := false;
  endfor;
  mem[0][0] := 1;
  mem[0][1] := 0;
  mem[1][0] := 0;
  mem[1][1] := 1;
  tile[0][0] := 1;
  tile[0][1] := 1;
  tile[1][0] := 0;
  tile[1][1] := 0;
  ref_mem := mem;
  ref_tile := tile;
  faults_left := FAULTS_MAX;
  reset_left := true;
end;

-- Issue rules of a memory op against the ops still in flight.
function may_issue(o: OpId): boolean;
begin
  for p: OpId do
    if ctx[p].active then
      if prog[p].kind = STORE then
        return false;
      endif;
      if prog[o].kind = STORE then
        return false;
      endif;
      if prog[p].tile = prog[o].tile then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

function any_active(): boolean;
begin
  return exists o: OpId do ctx[o].active endexists;
end;

function trap_ready(): boolean;
begin
  if !freeze | !rec_valid | trapped | decided | wait_idle then
    return false;
  endif;
  if ALT_TRAP_AT_DONE = 1 then
    return !ctx[rec_op].active;
  endif;
  return !any_active();
end;

procedure pop_queue();
begin
  for s: Slot do
    if s + 1 < fill then
      queue[s] := queue[s + 1];
    endif;
  endfor;
  fill := fill - 1;
  undefine queue[fill];
end;

-- The core flushes. A flush after the trap pulse lifts the freeze.
procedure flush(after_trap: boolean);
begin
  undefine queue;
  fill := 0;
  if ALT_FLUSH_KEEPS_DECIDED = 0 then
    decided := false;
    undefine dec;
  endif;
  if (after_trap & trapped) | (ALT_EARLY_FLUSH_LIFTS = 1 & freeze) then
    freeze := false;
    trapped := false;
    rec_valid := false;
    undefine rec_op;
    undefine rec_rank;
    mxu_issued := 0;
  endif;
  for o: OpId do
    if phase[o] = QUEUED then
      phase[o] := UNSENT;
    endif;
  endfor;
end;

-- The trap reaches the core, which checks it against its own record.
procedure pulse_trap();
  var oldest: OpId;
  var found: boolean;
begin
  trapped := true;
  assert !core_trap "second trap before the flush";
  found := false;
  for o: OpId do
    assert phase[o] != ISSUED "trap with a memory op outstanding";
    if phase[o] = FAULTED then
      if !found then
        oldest := o;
        found := true;
      elsif core_rank[o] < core_rank[oldest] then
        oldest := o;
      endif;
    endif;
  endfor;
  assert found "trap with no faulted op";
  assert oldest = rec_op "trap names a younger faulted op";
  core_trap := true;
end;

-- START

ruleset k0: Kind; k1: Kind; t1: Tile do
  startstate "program"
  begin
    prog[0].kind := k0;
    prog[0].tile := 0;
    prog[1].kind := k1;
    prog[1].tile := t1;
    init_run();
  end;
endruleset;

-- CORE

ruleset o: OpId do
  rule "core sends"
    (phase[o] = UNSENT | phase[o] = REPLAY) & !core_trap & fill < QDEPTH &
    (forall p: OpId do p < o -> (phase[p] != UNSENT & phase[p] != REPLAY) endforall)
  ==>
  begin
    queue[fill].op := o;
    if phase[o] = REPLAY then
      queue[fill].start := restart[o];
    else
      queue[fill].start := 0;
    endif;
    fill := fill + 1;
    phase[o] := QUEUED;
  end;
endruleset;

rule "core flush before the trap"
  !core_trap & (fill > 0 | decided | (freeze & !trapped))
==>
begin
  flush(false);
end;

rule "core flush after the trap"
  core_trap
==>
begin
  flush(true);
  for o: OpId do
    if phase[o] = FAULTED then
      phase[o] := REPLAY;
    endif;
    if phase[o] = DONE then
      undefine core_rank[o];
    endif;
  endfor;
  core_issued := 0;
  core_trap := false;
end;

-- MATRIX UNIT

rule "decide"
  fill > 0 & !decided & !freeze & !wait_idle & may_issue(queue[0].op)
==>
begin
  decided := true;
  dec := queue[0];
  pop_queue();
end;

rule "issue"
  decided
==>
  var o: OpId;
  var s: Row;
begin
  o := dec.op;
  s := dec.start;
  decided := false;
  undefine dec;
  assert !ctx[o].active "op issued while its context is live";

  ctx[o].active := true;
  ctx[o].next := s;
  for r: Row do
    ctx[o].back[r] := r < s;
  endfor;
  ctx[o].fault := false;
  undefine ctx[o].low;
  if prog[o].kind = STORE then
    ctx[o].data := tile[prog[o].tile];
  endif;
  assert mxu_issued < NOPS "more issues than ops in one epoch";
  ctx[o].rank := mxu_issued;
  mxu_issued := mxu_issued + 1;

  -- issued report
  assert phase[o] = QUEUED "issued report for an op that is not queued";
  phase[o] := ISSUED;
  core_rank[o] := core_issued;
  core_issued := core_issued + 1;
  for r: Row do
    fault_rows[o][r] := false;
  endfor;
end;

ruleset t: Tag do
  rule "request"
    !tags[t].busy & !wait_idle &
    (forall u: Tag do u < t -> tags[u].busy endforall) &
    (exists o: OpId do ctx[o].active & ctx[o].next < NROWS endexists)
  ==>
    var o: OpId;
    var found: boolean;
    var r: Row;
  begin
    -- oldest op with rows left
    found := false;
    for p: OpId do
      if ctx[p].active & ctx[p].next < NROWS then
        if !found then
          o := p;
          found := true;
        elsif ctx[p].rank < ctx[o].rank then
          o := p;
        endif;
      endif;
    endfor;
    r := ctx[o].next;
    ctx[o].next := ctx[o].next + 1;
    tags[t].busy := true;
    tags[t].op := o;
    tags[t].row := r;

    assert !lsu[t].busy "tag reused while outstanding";
    lsu[t].busy := true;
    lsu[t].write := prog[o].kind = STORE;
    lsu[t].op := o;
    lsu[t].row := r;
    if prog[o].kind = STORE then
      lsu[t].data := ctx[o].data[r];
    else
      undefine lsu[t].data;
    endif;
  end;
endruleset;

ruleset o: OpId do
  rule "memory done"
    ctx[o].active & ctx[o].next = NROWS &
    (forall r: Row do ctx[o].back[r] endforall)
  ==>
  begin
    assert phase[o] = ISSUED "done report for an op not in flight";
    if ctx[o].fault then
      assert fault_rows[o][ctx[o].low] "restart row did not fault";
      for r: Row do
        assert !(r < ctx[o].low & fault_rows[o][r]) "restart row above a faulting row";
      endfor;
      phase[o] := FAULTED;
      restart[o] := ctx[o].low;
    else
      for r: Row do
        assert !fault_rows[o][r] "fault not reported";
      endfor;
      phase[o] := DONE;
    endif;
    clear_ctx(o);
  end;
endruleset;

rule "trap"
  trap_ready()
==>
begin
  pulse_trap();
end;

rule "trap with a flush in the same cycle"
  trap_ready() & !core_trap
==>
begin
  pulse_trap();
  flush(false);
end;

rule "LSU idle seen"
  wait_idle & (forall t: Tag do !lsu[t].busy endforall)
==>
begin
  wait_idle := false;
  ref_mem := mem;
end;

rule "reset"
  reset_left
==>
begin
  reset_left := false;
  clear_mxu();
  clear_core();
  wait_idle := ALT_NO_IDLE_WAIT = 0;
  ref_tile := tile;
  if ALT_NO_IDLE_WAIT = 1 then
    ref_mem := mem;
  endif;
end;

-- LOAD-STORE UNIT

ruleset t: Tag; f: boolean do
  rule "response"
    lsu[t].busy & (!f | faults_left > 0)
  ==>
    var o: OpId;
    var r: Row;
    var rdata: Bit;
  begin
    -- LSU side
    if f then
      faults_left := faults_left - 1;
      fault_rows[lsu[t].op][lsu[t].row] := true;
    elsif lsu[t].write then
      mem[lsu[t].op][lsu[t].row] := lsu[t].data;
    else
      rdata := mem[lsu[t].op][lsu[t].row];
    endif;

    -- matrix unit side, dropped until the idle input is seen
    if !wait_idle then
      assert tags[t].busy "response on a free tag";
      o := tags[t].op;
      r := tags[t].row;
      assert lsu[t].op = o & lsu[t].row = r "response taken for another request";
      assert ctx[o].active "response for an op not in flight";
      if f then
        if !ctx[o].fault | r < ctx[o].low then
          ctx[o].low := r;
        endif;
        ctx[o].fault := true;
        freeze := true;
        if !rec_valid | (ALT_TRAP_FIRST_FAULT = 0 & ctx[o].rank < rec_rank) then
          rec_valid := true;
          rec_op := o;
          rec_rank := ctx[o].rank;
        endif;
      elsif prog[o].kind = LOAD then
        tile[prog[o].tile][r] := rdata;
      endif;
      ctx[o].back[r] := true;
      undefine tags[t];
      tags[t].busy := false;
    endif;

    undefine lsu[t];
    lsu[t].busy := false;
  end;
endruleset;

-- END OF A RUN

rule "program complete"
  (forall o: OpId do phase[o] = DONE endforall) &
  fill = 0 & !decided & !any_active() & !freeze & !wait_idle &
  (forall t: Tag do !lsu[t].busy & !tags[t].busy endforall)
==>
  var m: array [OpId] of Rows;
  var tl: array [Tile] of Rows;
begin
  m := ref_mem;
  tl := ref_tile;
  for o: OpId do
    if prog[o].kind = LOAD then
      tl[prog[o].tile] := m[o];
    else
      m[o] := tl[prog[o].tile];
    endif;
  endfor;
  for o: OpId do
    for r: Row do
      assert mem[o][r] = m[o][r] "memory differs from program order";
    endfor;
  endfor;
  for t: Tile do
    for r: Row do
      assert tile[t][r] = tl[t][r] "tile differs from program order";
    endfor;
  endfor;
  init_run();
end;

-- INVARIANTS

invariant "tag table matches the LSU"
  forall t: Tag do tags[t].busy -> lsu[t].busy endforall;
