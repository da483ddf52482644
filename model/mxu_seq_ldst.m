const
  NOPS: 3;        -- micro-ops in the program
  NROWS: 2;       -- rows per tile
  NTAGS: 2;
  NTILES: 2;
  NCTX: 2;        -- memory-op contexts
  QDEPTH: 2;
  STEPS: 5;       -- read cycles of an array slot
  FAULTS_MAX: 1;  -- fault responses per program run

  -- REJECTED RULES, 1 selects the alternative
  ALT_EARLY_FLUSH_LIFTS: 0;    -- a flush before the trap lifts the freeze
  ALT_FLUSH_KEEPS_DECIDED: 0;  -- a flush in the decision cycle leaves the op to issue
  ALT_NO_WAR: 0;               -- a LOAD ignores the read-busy countdown
  ALT_LOAD_PASSES_STORE: 0;    -- a LOAD issues past an incomplete STORE

type
  OpId: 0..NOPS-1;
  Ver: 0..NOPS;                -- writer of a row, NOPS is the initial contents
  Rank: 0..NOPS;
  Row: 0..NROWS-1;
  RowNext: 0..NROWS;
  Tag: 0..NTAGS-1;
  TagSel: 0..NTAGS;            -- NTAGS is no response
  Tile: 0..NTILES-1;
  CtxId: 0..NCTX-1;
  Slot: 0..QDEPTH-1;
  Fill: 0..QDEPTH;
  Count: 0..STEPS;
  FaultCount: 0..FAULTS_MAX;
  Kind: enum { MMA, LOAD, STORE };
  Phase: enum { UNSENT, QUEUED, ISSUED, DONE, FAULTED, REPLAY };

  OpDesc: record
    kind: Kind;
    tile: Tile;                -- MMA reads it on both ports
  end;

  Entry: record
    op: OpId;
    start: Row;
  end;

  Context: record
    active: boolean;
    op: OpId;
    next: RowNext;
    back: array [Row] of boolean;
    fault: boolean;
    low: Row;
    rank: Rank;
    wait: Count;               -- STORE rows ready when zero
  end;

  TagEntry: record
    busy: boolean;
    ctx: CtxId;
    row: Row;
  end;

  Response: record
    valid: boolean;
    ctx: CtxId;
    row: Row;
    fault: boolean;
  end;

var
  prog: array [OpId] of OpDesc;

  -- CORE
  phase: array [OpId] of Phase;
  restart: array [OpId] of Row;
  core_rank: array [OpId] of Rank;
  core_issued: Rank;
  core_trap: boolean;

  -- SEQUENCER
  queue: array [Slot] of Entry;
  fill: Fill;
  dec_valid: boolean;
  dec: Entry;
  arr_busy: Count;             -- read cycles left on the tile ports
  arr_op: OpId;
  read_busy: array [Tile] of Count;
  store_busy: array [Tile] of boolean;
  write_pending: array [Tile] of boolean;
  freeze: boolean;
  trapped: boolean;
  rec_valid: boolean;
  rec_op: OpId;
  rec_rank: Rank;
  issue_rank: Rank;

  -- LOAD-STORE PATH
  ctx: array [CtxId] of Context;
  tags: array [Tag] of TagEntry;
  rsp_r: Response;
  sb_busy: boolean;

  -- LSU AND STORAGE, as writer versions
  lsu: array [Tag] of record busy: boolean; op: OpId; row: Row; end;
  mem_ver: array [Row] of Ver;
  tile_ver: array [Tile] of array [Row] of Ver;
  faults_left: FaultCount;

-- PROGRAM ORDER REFERENCE

function last_load(p: Ver; t: Tile): Ver;
  var v: Ver;
begin
  v := NOPS;
  for o: OpId do
    if o < p & prog[o].kind = LOAD & prog[o].tile = t then
      v := o;
    endif;
  endfor;
  return v;
end;

function last_store(p: Ver): Ver;
  var v: Ver;
begin
  v := NOPS;
  for o: OpId do
    if o < p & prog[o].kind = STORE then
      v := o;
    endif;
  endfor;
  return v;
end;

-- HELPERS

-- Ends the freeze and forgets the trap record, at reset and at the flush after a trap
procedure lift_freeze();
begin
  freeze := false;
  trapped := false;
  rec_valid := false;
  undefine rec_op;
  undefine rec_rank;
  issue_rank := 0;
end;

procedure init_run();
begin
  for o: OpId do
    phase[o] := UNSENT;
  endfor;
  undefine restart;
  undefine core_rank;
  core_issued := 0;
  core_trap := false;

  undefine queue;
  fill := 0;
  dec_valid := false;
  undefine dec;
  arr_busy := 0;
  undefine arr_op;
  for t: Tile do
    read_busy[t] := 0;
    store_busy[t] := false;
    write_pending[t] := false;
    for r: Row do
      tile_ver[t][r] := NOPS;
    endfor;
  endfor;
  lift_freeze();

  for c: CtxId do
    undefine ctx[c];
    ctx[c].active := false;
  endfor;
  for t: Tag do
    undefine tags[t];
    tags[t].busy := false;
    undefine lsu[t];
    lsu[t].busy := false;
  endfor;
  undefine rsp_r;
  rsp_r.valid := false;
  sb_busy := false;
  for r: Row do
    mem_ver[r] := NOPS;
  endfor;
  faults_left := FAULTS_MAX;
end;

function is_mem(o: OpId): boolean;
begin
  return prog[o].kind != MMA;
end;

function incomplete(k: Kind): boolean;
begin
  if dec_valid & prog[dec.op].kind = k then
    return true;
  endif;
  return exists c: CtxId do ctx[c].active & prog[ctx[c].op].kind = k endexists;
end;

function ctx_avail(): boolean;
  var n: 0..NCTX;
begin
  n := 0;
  for c: CtxId do
    if !ctx[c].active then
      n := n + 1;
    endif;
  endfor;
  if dec_valid & is_mem(dec.op) then
    return n > 1;
  endif;
  return n > 0;
end;

-- Issue rules for the queue head, from registered state only.
function may_decide(o: OpId): boolean;
  var t: Tile;
begin
  t := prog[o].tile;
  switch prog[o].kind
  case MMA:
    return arr_busy <= 1 & !write_pending[t];
  case STORE:
    return arr_busy <= 1 & !write_pending[t] & !incomplete(LOAD) & !incomplete(STORE) &
           ctx_avail() & !sb_busy & !(dec_valid & prog[dec.op].kind = STORE);
  case LOAD:
    return !write_pending[t] & (read_busy[t] <= 2 | ALT_NO_WAR = 1) & !store_busy[t] &
           (!incomplete(STORE) | ALT_LOAD_PASSES_STORE = 1) & ctx_avail();
  endswitch;
end;

function quiet(): boolean;
begin
  return !dec_valid & arr_busy = 0 & !rsp_r.valid &
         (forall t: Tile do read_busy[t] = 0 endforall) &
         (forall c: CtxId do !ctx[c].active endforall);
end;

-- ONE CLOCK CYCLE

ruleset send: boolean; flush: boolean; rsp: TagSel; flt: boolean do
  rule "cycle"
    (send -> (!core_trap & fill < QDEPTH &
              exists o: OpId do phase[o] = UNSENT | phase[o] = REPLAY endexists)) &
    (flush -> (core_trap | exists o: OpId do phase[o] = QUEUED endexists)) &
    (rsp < NTAGS -> lsu[rsp].busy) &
    (rsp = NTAGS -> !flt) &
    (flt -> faults_left > 0)
  ==>
    var head: Entry;
    var decide: boolean;
    var issue: boolean;
    var iss: Entry;
    var reading: boolean;
    var rd_op: OpId;
    var wr_valid: boolean;
    var wr_tile: Tile;
    var wr_row: Row;
    var cpl: boolean;
    var cpl_ctx: CtxId;
    var trap: boolean;
    var req: boolean;
    var req_ctx: CtxId;
    var req_tag: Tag;
    var next_op: OpId;
    var oldest: OpId;
    var found: boolean;
    var c: CtxId;
    var o: OpId;
    var r: Row;
    var v: Ver;
  begin
    -- DECISION for the next cycle
    decide := false;
    if fill > 0 & !freeze & (!flush | ALT_FLUSH_KEEPS_DECIDED = 1) then
      head := queue[0];
      decide := may_decide(head.op);
    endif;
    assert !(quiet() & fill > 0 & !freeze & !flush & !decide) "idle unit does not issue";
    assert quiet() -> (!sb_busy & forall t: Tile do !write_pending[t] & !store_busy[t] endforall)
      "busy flag left set";
    assert (quiet() & freeze) -> rec_valid "freeze with no fault record";

    issue := dec_valid;
    if issue then
      iss := dec;
    endif;

    -- TILE READS of the op on the ports
    reading := arr_busy > 0;
    if reading then
      rd_op := arr_op;
      for rr: Row do
        assert tile_ver[prog[rd_op].tile][rr] = last_load(rd_op, prog[rd_op].tile)
          "read sees a tile a load still owns";
      endfor;
    endif;

    -- REGISTERED RESPONSE: row write, fault, completion
    wr_valid := false;
    cpl := false;
    if rsp_r.valid then
      c := rsp_r.ctx;
      o := ctx[c].op;
      r := rsp_r.row;
      if rsp_r.fault then
        if !ctx[c].fault | r < ctx[c].low then
          ctx[c].low := r;
        endif;
        ctx[c].fault := true;
        if !rec_valid then
          rec_valid := true;
          rec_op := o;
          rec_rank := ctx[c].rank;
        elsif ctx[c].rank < rec_rank then
          rec_op := o;
          rec_rank := ctx[c].rank;
        endif;
      elsif prog[o].kind = LOAD then
        wr_valid := true;
        wr_tile := prog[o].tile;
        wr_row := r;
      endif;
      ctx[c].back[r] := true;
      if ctx[c].next = NROWS & forall rr: Row do ctx[c].back[rr] endforall then
        cpl := true;
        cpl_ctx := c;
      endif;
    endif;
    assert !(wr_valid & reading & prog[rd_op].tile = wr_tile) "read and write of one tile in a cycle";

    -- TRAP
    trap := freeze & rec_valid & !trapped & !dec_valid & !rsp_r.valid &
            forall cc: CtxId do !ctx[cc].active endforall;

    -- REQUEST from the oldest context with rows ready, lowest free tag
    req := false;
    for cc: CtxId do
      if ctx[cc].active & ctx[cc].next < NROWS & ctx[cc].wait = 0 then
        if !req then
          req := true;
          req_ctx := cc;
        elsif ctx[cc].rank < ctx[req_ctx].rank then
          req_ctx := cc;
        endif;
      endif;
    endfor;
    if req then
      req := false;
      for t: Tag do
        if !req & !tags[t].busy then
          req := true;
          req_tag := t;
        endif;
      endfor;
    endif;

    -- CORE: issued and done reports, trap, then its own flush and send
    if issue then
      assert phase[iss.op] = QUEUED "issued report for an op that is not queued";
      if is_mem(iss.op) then
        phase[iss.op] := ISSUED;
        core_rank[iss.op] := core_issued;
        core_issued := core_issued + 1;
      else
        phase[iss.op] := DONE;
      endif;
    endif;
    if cpl then
      o := ctx[cpl_ctx].op;
      assert phase[o] = ISSUED "done report for an op not in flight";
      if ctx[cpl_ctx].fault then
        phase[o] := FAULTED;
        restart[o] := ctx[cpl_ctx].low;
      else
        phase[o] := DONE;
        undefine core_rank[o];
      endif;
    endif;
    if trap then
      assert !core_trap "second trap before the flush";
      found := false;
      for p: OpId do
        assert phase[p] != ISSUED "trap with a memory op outstanding";
        if phase[p] = FAULTED then
          if !found then
            oldest := p;
            found := true;
          elsif core_rank[p] < core_rank[oldest] then
            oldest := p;
          endif;
        endif;
      endfor;
      assert found "trap with no faulted op";
      assert oldest = rec_op "trap does not name the oldest faulted op";
    endif;
    if flush then
      for p: OpId do
        if phase[p] = QUEUED then
          phase[p] := UNSENT;
        endif;
        if core_trap & phase[p] = FAULTED then
          phase[p] := REPLAY;
        endif;
      endfor;
      if core_trap then
        core_trap := false;
        core_issued := 0;
        undefine core_rank;
      endif;
    endif;
    if trap then
      core_trap := true;
    endif;
    if send & !flush then
      found := false;
      for p: OpId do
        if !found & (phase[p] = UNSENT | phase[p] = REPLAY) then
          next_op := p;
          found := true;
        endif;
      endfor;
      queue[fill].op := next_op;
      if phase[next_op] = REPLAY then
        queue[fill].start := restart[next_op];
      else
        queue[fill].start := 0;
      endif;
      fill := fill + 1;
      phase[next_op] := QUEUED;
      undefine restart[next_op];
    endif;

    -- LSU: accept the request, return one response
    if rsp < NTAGS then
      o := lsu[rsp].op;
      r := lsu[rsp].row;
      if flt then
        faults_left := faults_left - 1;
      elsif prog[o].kind = LOAD then
        assert mem_ver[r] = last_store(o) "load reads memory out of order";
      else
        mem_ver[r] := o;
      endif;
      undefine lsu[rsp];
      lsu[rsp].busy := false;
    endif;
    if req then
      assert !lsu[req_tag].busy "tag reused while outstanding";
      lsu[req_tag].busy := true;
      lsu[req_tag].op := ctx[req_ctx].op;
      lsu[req_tag].row := ctx[req_ctx].next;
    endif;

    -- LOAD-STORE PATH REGISTERS
    if wr_valid then
      tile_ver[wr_tile][wr_row] := ctx[rsp_r.ctx].op;
    endif;
    if cpl then
      o := ctx[cpl_ctx].op;
      if prog[o].kind = LOAD then
        write_pending[prog[o].tile] := false;
      endif;
      if prog[o].kind = STORE then
        store_busy[prog[o].tile] := false;
      endif;
      undefine ctx[cpl_ctx];
      ctx[cpl_ctx].active := false;
    endif;
    if rsp_r.valid then
      if rsp_r.fault then
        freeze := true;
      endif;
    endif;
    undefine rsp_r;
    rsp_r.valid := false;
    if rsp < NTAGS then
      rsp_r.valid := true;
      rsp_r.ctx := tags[rsp].ctx;
      rsp_r.row := tags[rsp].row;
      rsp_r.fault := flt;
      undefine tags[rsp];
      tags[rsp].busy := false;
    endif;
    for cc: CtxId do
      if ctx[cc].active & ctx[cc].wait > 0 then
        ctx[cc].wait := ctx[cc].wait - 1;
      endif;
    endfor;
    if req then
      tags[req_tag].busy := true;
      tags[req_tag].ctx := req_ctx;
      tags[req_tag].row := ctx[req_ctx].next;
      ctx[req_ctx].next := ctx[req_ctx].next + 1;
      if prog[ctx[req_ctx].op].kind = STORE & ctx[req_ctx].next = NROWS then
        sb_busy := false;
      endif;
    endif;
    if issue & is_mem(iss.op) then
      found := false;
      for cc: CtxId do
        assert !(ctx[cc].active & ctx[cc].op = iss.op) "op issued while its context is live";
        if !found & !ctx[cc].active then
          c := cc;
          found := true;
        endif;
      endfor;
      assert found "no free context";
      ctx[c].active := true;
      ctx[c].op := iss.op;
      ctx[c].next := iss.start;
      for rr: Row do
        ctx[c].back[rr] := rr < iss.start;
      endfor;
      ctx[c].fault := false;
      undefine ctx[c].low;
      assert issue_rank < NOPS "more issues than ops in one epoch";
      ctx[c].rank := issue_rank;
      issue_rank := issue_rank + 1;
      if prog[iss.op].kind = STORE then
        ctx[c].wait := STEPS - 1;
        sb_busy := true;
      else
        ctx[c].wait := 0;
      endif;
    endif;

    -- SEQUENCER REGISTERS
    if arr_busy > 0 then
      arr_busy := arr_busy - 1;
      if arr_busy = 0 then
        undefine arr_op;
      endif;
    endif;
    for t: Tile do
      if read_busy[t] > 0 then
        read_busy[t] := read_busy[t] - 1;
      endif;
    endfor;
    dec_valid := false;
    undefine dec;
    if decide then
      -- pop before the flush below empties the queue
      for s: Slot do
        if s + 1 < fill then
          queue[s] := queue[s + 1];
        endif;
      endfor;
      fill := fill - 1;
      undefine queue[fill];
      dec_valid := true;
      dec := head;
      switch prog[head.op].kind
      case MMA, STORE:
        arr_busy := STEPS;
        arr_op := head.op;
        read_busy[prog[head.op].tile] := STEPS;
        if prog[head.op].kind = STORE then
          store_busy[prog[head.op].tile] := true;
        endif;
      case LOAD:
        write_pending[prog[head.op].tile] := true;
      endswitch;
    endif;
    if trap then
      trapped := true;
    endif;
    if flush then
      undefine queue;
      fill := 0;
      if trapped & !trap | (ALT_EARLY_FLUSH_LIFTS = 1 & freeze) then
        lift_freeze();
      endif;
    endif;
  end;
endruleset;

-- START AND END OF A RUN

ruleset k0: Kind; k1: Kind; k2: Kind; t1: Tile; t2: Tile do
  startstate "program"
  begin
    prog[0].kind := k0;
    prog[0].tile := 0;
    prog[1].kind := k1;
    prog[1].tile := t1;
    prog[2].kind := k2;
    prog[2].tile := t2;
    init_run();
  end;
endruleset;

rule "program complete"
  (forall o: OpId do phase[o] = DONE endforall) & quiet() & fill = 0 & !freeze &
  (forall t: Tag do !lsu[t].busy endforall)
==>
begin
  for t: Tile do
    for r: Row do
      assert tile_ver[t][r] = last_load(NOPS, t) "tile differs from program order";
    endfor;
  endfor;
  for r: Row do
    assert mem_ver[r] = last_store(NOPS) "memory differs from program order";
  endfor;
  init_run();
end;
