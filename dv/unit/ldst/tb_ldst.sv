module tb_ldst;
  import mxu_pkg::*;
  import mxu_spec_pkg::*;

  localparam int SLICE_BITS = LANES * 8;
  localparam int MAX_CYCLES = 400_000;
  localparam int STALL_CYCLES = 2_000;
  localparam int LAT_MIN = 4;
  localparam int LAT_MAX = 30;
  localparam int N_REGIONS = 4;
  localparam int HOLD_CYCLES = 40;

  // OP RECORD
  class op_c;
    int unsigned seq;
    id_t id;
    bit write;
    tile_t tile;
    addr_t base;
    addr_t stride;
    int start;
    row_data_t data[ROWS];  // expected load rows, or the stored tile
    bit responded[ROWS];
    bit faulted[ROWS];
    cause_t cause[ROWS];
    bit written[ROWS];
    bit force_fault[ROWS];
    int force_lat[ROWS];
    int fault_ordinal;  // fault responses delivered up to this op's last one
    longint fault_cycle;  // delivery of this op's first fault
    int accepted;
    bit barrier;  // sent only once nothing else is live

    function automatic addr_t row_addr(int r);
      return base + addr_t'(r) * stride;
    endfunction

    function automatic int rows();
      return ROWS - start;
    endfunction

    function automatic int lowest_fault();
      for (int r = start; r < ROWS; r++) begin
        if (faulted[r]) return r;
      end
      return -1;
    endfunction
  endclass

  // LSU ENTRY
  class lsu_ent_c;
    tag_t tag;
    op_c op;
    int row;
    longint due;
    bit stale;
    bit fault;
    cause_t cause;
    row_data_t data;
  endclass

  // DUT PORTS
  logic clk;
  logic rst_n;
  mem_cmd_t mem_cmd;
  logic trap;
  logic ctx_free;
  logic sb_free;
  arr_ctl_t store_ctl;
  logic [ROWS-1:0][SLICE_BITS-1:0] store_col;
  crow_rd_data_t crow_rd_data;
  trf_wr_t trf_wr;
  crow_wr_t crow_wr;
  logic mem_req_valid;
  logic mem_req_ready;
  mem_req_t mem_req;
  logic mem_rsp_valid;
  mem_rsp_t mem_rsp;
  logic mem_idle;
  mem_cpl_t mem_cpl;
  logic fault_seen;
  logic mem_busy;
  fault_rec_t fault_rec;

  mxu_ldst #(
      .ROWS (ROWS),
      .LANES(LANES)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_mem_cmd      (mem_cmd),
      .i_trap         (trap),
      .o_ctx_free     (ctx_free),
      .o_sb_free      (sb_free),
      .i_store_ctl    (store_ctl),
      .i_store_col    (store_col),
      .i_crow_rd_data (crow_rd_data),
      .o_trf_wr       (trf_wr),
      .o_crow_wr      (crow_wr),
      .o_mem_req_valid(mem_req_valid),
      .i_mem_req_ready(mem_req_ready),
      .o_mem_req      (mem_req),
      .i_mem_rsp_valid(mem_rsp_valid),
      .i_mem_rsp      (mem_rsp),
      .i_mem_idle     (mem_idle),
      .o_mem_cpl      (mem_cpl),
      .o_fault_seen   (fault_seen),
      .o_mem_busy     (mem_busy),
      .o_fault_rec    (fault_rec)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // TESTBENCH STATE
  longint cyc;
  longint last_progress;
  logic [63:0] ref_mem[addr_t];  // what the stores should have left, by 8-byte word
  logic [63:0] lsu_mem[addr_t];  // what the LSU model holds
  addr_t region[N_REGIONS];

  op_c live_id[id_t];
  op_c live_tile[N_TILES];
  int live_count;
  int live_stores;
  op_c exp_op_q[$];
  int exp_row_q[$];
  op_c tmpl_q[$];  // directed ops and replays, sent before random ones
  op_c next_op;  // the random op at the head of the program, held until it may issue
  op_c faulted_q[$];  // completed ops with a fault since the last trap
  bit fault_id_seen[id_t];
  op_c last_store;
  longint store_drained_at;
  id_t next_id;
  int unsigned next_seq;
  bit frozen;
  int trap_check;
  bit force_cmd;

  op_c feed_op;
  bit feed_active;
  int feed_idx;
  int feed_perm[ROWS];

  lsu_ent_c lsu_q[$];
  bit need_idle;
  int fault_delivered;
  int fault_seen_count;

  int reset_left;
  int reset_timer;

  // backpressure after reset
  bit req_held;  // request left waiting at the last edge
  mem_req_t held_req;
  int hold_left;  // cycles of ready held low
  int n_held;

  // phase settings
  string phase_name;
  int cmds_left;
  int cfg_ready_pct;
  int cfg_fault_pm;
  int cfg_store_pct;
  int cfg_issue_pct;
  int cfg_start_rand;
  int cfg_reset_gap;
  int cfg_reserved_pct;

  // statistics
  bit bw_on;
  longint bw_first;
  longint bw_last;
  int bw_rows;
  int n_loads;
  int n_stores;
  int n_rows_written;
  int n_rows_stored;
  int n_faults;
  int n_traps;
  int n_resets;
  int n_reserved;

  // FAILURE
  task automatic fail(string msg);
    $display("RESULT: FAIL tb_ldst cycle %0d: %s", cyc, msg);
    $fatal(1, "tb_ldst failed");
  endtask

  // MEMORY MODEL
  function automatic logic [63:0] init_word(addr_t k);
    logic [63:0] x;
    x = (k + 64'h0123_4567_89AB_CDEF) * 64'h9E37_79B9_7F4A_7C15;
    return x ^ (x >> 29);
  endfunction

  function automatic logic [7:0] ref_byte(addr_t a);
    addr_t k = a >> 3;
    logic [63:0] w = ref_mem.exists(k) ? ref_mem[k] : init_word(k);
    return w[8*a[2:0]+:8];
  endfunction

  function automatic logic [7:0] lsu_byte(addr_t a);
    addr_t k = a >> 3;
    logic [63:0] w = lsu_mem.exists(k) ? lsu_mem[k] : init_word(k);
    return w[8*a[2:0]+:8];
  endfunction

  function automatic row_data_t ref_read(addr_t a);
    row_data_t d;
    for (int i = 0; i < ROW_BYTES; i++) d[8*i+:8] = ref_byte(a + addr_t'(i));
    return d;
  endfunction

  function automatic row_data_t lsu_read(addr_t a);
    row_data_t d;
    for (int i = 0; i < ROW_BYTES; i++) d[8*i+:8] = lsu_byte(a + addr_t'(i));
    return d;
  endfunction

  function automatic void ref_write(addr_t a, row_data_t d);
    for (int i = 0; i < ROW_BYTES; i++) begin
      addr_t b = a + addr_t'(i);
      addr_t k = b >> 3;
      logic [63:0] w = ref_mem.exists(k) ? ref_mem[k] : init_word(k);
      w[8*b[2:0]+:8] = d[8*i+:8];
      ref_mem[k] = w;
    end
  endfunction

  function automatic void lsu_write(addr_t a, row_data_t d);
    for (int i = 0; i < ROW_BYTES; i++) begin
      addr_t b = a + addr_t'(i);
      addr_t k = b >> 3;
      logic [63:0] w = lsu_mem.exists(k) ? lsu_mem[k] : init_word(k);
      w[8*b[2:0]+:8] = d[8*i+:8];
      lsu_mem[k] = w;
    end
  endfunction

  function automatic row_data_t random_row();
    row_data_t d;
    for (int i = 0; i < ROW_W / 32; i++) d[32*i+:32] = $urandom;
    return d;
  endfunction

  function automatic int unsigned urand(int unsigned n);
    return $urandom % n;
  endfunction

  function automatic addr_t random_addr();
    return {$urandom, $urandom};
  endfunction

  // RANDOM OPS
  function automatic addr_t pick_stride();
    case (urand(
        12
    ))
      0: return 64'd0;
      1: return 64'd32;
      2: return 64'd16;
      3: return 64'd4096;
      4: return -64'd64;
      5: return -64'd4096;
      6: return random_addr();
      7: return addr_t'(urand(512));
      default: return addr_t'(64 * (1 + urand(8)));
    endcase
  endfunction

  function automatic addr_t pick_base();
    case (urand(
        10
    ))
      0: return 64'hFFFF_FFFF_FFFF_FE00 + addr_t'(urand(512));
      1: return random_addr();
      default: return region[urand(N_REGIONS)] + addr_t'(urand(4096));
    endcase
  endfunction

  function automatic op_c new_op(bit write, tile_t tile, addr_t base, addr_t stride, int start);
    op_c op = new();
    op.write = write;
    op.tile = tile;
    op.base = base;
    op.stride = stride;
    op.start = start;
    op.barrier = 1'b0;
    for (int r = 0; r < ROWS; r++) begin
      op.force_fault[r] = 1'b0;
      op.force_lat[r]   = 0;
    end
    if (write) begin
      for (int r = 0; r < ROWS; r++) op.data[r] = random_row();
    end
    return op;
  endfunction

  function automatic int free_tile(bit c_only);
    int choices[$];
    for (int t = 0; t < N_TILES; t++) begin
      if (live_tile[t] == null && (!c_only || t >= int'(TILE_C0))) choices.push_back(t);
    end
    if (choices.size() == 0) return -1;
    return choices[urand(choices.size())];
  endfunction

  function automatic op_c random_op();
    bit write = urand(100) < cfg_store_pct;
    int tile = free_tile(1'b0);
    int start = cfg_start_rand != 0 && (urand(3) == 0) ? int'(urand(ROWS)) : 0;
    if (tile < 0) return null;
    return new_op(write, tile_t'(tile), pick_base(), pick_stride(), start);
  endfunction

  // Replays keep the op and start at its restart row, as the core would send them.
  function automatic op_c replay_of(op_c old);
    op_c op = new_op(old.write, old.tile, old.base, old.stride, old.lowest_fault());
    for (int r = 0; r < ROWS; r++) op.data[r] = old.data[r];
    return op;
  endfunction

  // MONITOR: ROW WRITES
  task automatic check_row_write(int tile, row_idx_t row, row_data_t data);
    op_c op = live_tile[tile];
    int  r = int'(row);
    if (op == null || op.write) fail($sformatf("row write to tile %0d with no live load", tile));
    if (r < op.start) fail($sformatf("op %0d row %0d written below start row", op.id, r));
    if (!op.responded[r]) fail($sformatf("op %0d row %0d written before its response", op.id, r));
    if (op.faulted[r]) fail($sformatf("op %0d row %0d written after a fault", op.id, r));
    if (op.written[r]) fail($sformatf("op %0d row %0d written twice", op.id, r));
    if (data !== op.data[r]) fail($sformatf("op %0d row %0d data mismatch", op.id, r));
    op.written[r] = 1'b1;
    n_rows_written++;
  endtask

  // MONITOR: COMPLETION
  task automatic check_cpl();
    op_c op;
    int  low;
    if (!live_id.exists(mem_cpl.report.id)) begin
      fail($sformatf("completion of unknown op %0d", mem_cpl.report.id));
    end
    op = live_id[mem_cpl.report.id];
    if (mem_cpl.write !== op.write || mem_cpl.tile !== op.tile) fail("completion kind or tile");
    for (int r = op.start; r < ROWS; r++) begin
      if (!op.responded[r]) fail($sformatf("op %0d completed before row %0d responded", op.id, r));
      if (!op.write && !op.faulted[r] && !op.written[r]) begin
        fail($sformatf("op %0d completed before row %0d was written", op.id, r));
      end
    end
    low = op.lowest_fault();
    if (low < 0) begin
      if (mem_cpl.report.fault || mem_cpl.report.row != 0 || mem_cpl.report.cause != 0) begin
        fail($sformatf("op %0d reports a fault it did not have", op.id));
      end
    end else begin
      if (!mem_cpl.report.fault || int'(mem_cpl.report.row) != low ||
          mem_cpl.report.cause != op.cause[low]) begin
        fail($sformatf(
             "op %0d fault report %0d/%0d/%0d, expected row %0d cause %0d",
             op.id,
             mem_cpl.report.fault,
             mem_cpl.report.row,
             mem_cpl.report.cause,
             low,
             op.cause[low]
             ));
      end
      if (fault_seen_count < op.fault_ordinal) fail("fault_seen later than the completion");
      if (!fault_rec.valid) fail("fault record not valid at a faulted completion");
      faulted_q.push_back(op);
      n_faults++;
    end

    // stores land in row order, faulted rows stay untouched
    if (op.write) begin
      for (int r = op.start; r < ROWS; r++) begin
        if (!op.faulted[r]) begin
          ref_write(op.row_addr(r), op.data[r]);
          n_rows_stored++;
        end
      end
      n_stores++;
    end else begin
      n_loads++;
    end

    live_id.delete(op.id);
    live_tile[op.tile] = null;
    live_count--;
    if (op.write) live_stores--;
    last_progress = cyc;
  endtask

  // MONITOR: ALL OUTPUTS OF ONE CYCLE
  task automatic monitor();
    if (!rst_n) begin
      if (mem_req_valid || mem_cpl.valid || fault_seen || trf_wr.valid || crow_wr.valid) begin
        fail("output active in reset");
      end
      return;
    end

    if (trf_wr.valid && crow_wr.valid) fail("two row writes in one cycle");
    if (trf_wr.valid) check_row_write(int'(trf_wr.tile), trf_wr.row, trf_wr.data);
    if (crow_wr.valid)
      check_row_write(int'(TILE_C0) + int'(crow_wr.c_tile), crow_wr.row, crow_wr.data);

    if (fault_seen) begin
      fault_seen_count++;
      if (fault_seen_count > fault_delivered) fail("fault_seen without a fault response");
      frozen = 1'b1;
    end

    if (mem_cpl.valid) check_cpl();

    if (trap_check == 0 && fault_rec.valid && !fault_id_seen.exists(fault_rec.id)) begin
      fail($sformatf("fault record names op %0d, which has no fault", fault_rec.id));
    end

    if (trap_check > 0) begin
      trap_check--;
      if (trap_check == 0 && fault_rec.valid) fail("fault record not cleared by the trap");
    end

    // contexts, counting a command in this cycle
    if (ctx_free !== (live_count < MEM_IN_FLIGHT)) begin
      fail($sformatf("ctx_free %0d with %0d ops live", ctx_free, live_count));
    end
    if (mem_busy !== (live_count > 0))
      fail($sformatf("mem_busy %0d with %0d live", mem_busy, live_count));
    if (store_drained_at >= 0 && store_drained_at < cyc && !(mem_cmd.valid && mem_cmd.write) &&
        !sb_free) begin
      fail("store buffer not free after the last row was taken");
    end
  endtask

  // LSU MODEL
  task automatic lsu_accept();
    op_c op;
    int r;
    lsu_ent_c e;
    if (need_idle) fail("request before the LSU was seen idle");
    if (exp_op_q.size() == 0) fail("request with no row due");
    op = exp_op_q.pop_front();
    r  = exp_row_q.pop_front();
    if (mem_req.write !== op.write) fail($sformatf("op %0d row %0d request kind", op.id, r));
    if (mem_req.addr !== op.row_addr(r)) begin
      fail($sformatf(
           "op %0d row %0d address %h, expected %h", op.id, r, mem_req.addr, op.row_addr(r)));
    end
    if (op.write && mem_req.data !== op.data[r])
      fail($sformatf("op %0d row %0d store data", op.id, r));
    foreach (lsu_q[i]) begin
      if (lsu_q[i].tag == mem_req.tag)
        fail($sformatf("tag %0d reused while outstanding", mem_req.tag));
    end

    e = new();
    e.tag = mem_req.tag;
    e.op = op;
    e.row = r;
    e.stale = 1'b0;
    e.fault = op.force_fault[r] || (urand(1000) < cfg_fault_pm);
    e.cause = cause_t'(1 + urand(15));
    e.due = cyc + longint
        '(op.force_lat[r] != 0 ? op.force_lat[r] : LAT_MIN + int'(urand(LAT_MAX - LAT_MIN + 1)));
    if (e.fault) e.data = random_row();
    else if (op.write) lsu_write(mem_req.addr, mem_req.data);
    else e.data = lsu_read(mem_req.addr);
    lsu_q.push_back(e);

    op.accepted++;
    if (op.write && op.accepted == op.rows()) store_drained_at = cyc;
    if (bw_on) begin
      if (bw_rows == 0) bw_first = cyc;
      bw_last = cyc;
      bw_rows++;
    end
    last_progress = cyc;
  endtask

  task automatic lsu_step();
    int pick = -1;
    lsu_ent_c e;
    if (rst_n && req_held && !(mem_req_valid && mem_req === held_req)) begin
      fail("request withdrawn or changed while ready was low");
    end
    req_held = rst_n && mem_req_valid && !mem_req_ready;
    held_req = mem_req;
    if (req_held && hold_left > 0) n_held++;

    if (rst_n && mem_req_valid && need_idle) fail("request before the LSU was seen idle");
    if (rst_n && mem_req_valid && mem_req_ready) lsu_accept();
    if (rst_n && mem_idle) need_idle = 1'b0;

    // one response a cycle, the longest waiting first
    foreach (lsu_q[i]) begin
      if (lsu_q[i].due <= cyc + 1 && (pick < 0 || lsu_q[i].due < lsu_q[pick].due)) pick = i;
    end
    if (pick >= 0) begin
      e = lsu_q[pick];
      lsu_q.delete(pick);
      mem_rsp_valid <= 1'b1;
      mem_rsp.tag   <= e.tag;
      mem_rsp.data  <= e.data;
      mem_rsp.fault <= e.fault;
      mem_rsp.cause <= e.fault ? e.cause : cause_t'($urandom);
      if (!e.stale) begin
        e.op.responded[e.row] = 1'b1;
        if (e.fault) begin
          if (e.op.lowest_fault() < 0) e.op.fault_cycle = cyc + 1;
          e.op.faulted[e.row] = 1'b1;
          e.op.cause[e.row]   = e.cause;
          fault_delivered++;
          e.op.fault_ordinal = fault_delivered;
          fault_id_seen[e.op.id] = 1'b1;
        end
      end
      last_progress = cyc;
    end else begin
      mem_rsp_valid <= 1'b0;
      mem_rsp.tag   <= tag_t'($urandom);
      mem_rsp.data  <= random_row();
      mem_rsp.fault <= 1'($urandom);
      mem_rsp.cause <= cause_t'($urandom);
    end
    mem_req_ready <= hold_left == 0 && urand(100) < cfg_ready_pct;
    if (rst_n && reset_left == 0 && hold_left > 0) hold_left--;
    mem_idle <= lsu_q.size() == 0 && pick < 0;
  endtask

  // RESET CONTROL
  // Ops in flight at reset are lost, so every expectation about them is dropped.
  task automatic start_reset(int cycles);
    reset_left = cycles;
    rst_n <= 1'b0;
    live_id.delete();
    foreach (live_tile[t]) live_tile[t] = null;
    live_count  = 0;
    live_stores = 0;
    exp_op_q.delete();
    exp_row_q.delete();
    tmpl_q.delete();
    faulted_q.delete();
    fault_id_seen.delete();
    frozen = 1'b0;
    trap_check = 0;
    feed_active = 1'b0;
    foreach (lsu_q[i]) lsu_q[i].stale = 1'b1;
    need_idle = 1'b1;
    ref_mem = lsu_mem;
    fault_delivered = 0;
    fault_seen_count = 0;
    last_store = null;
    store_drained_at = -1;
    req_held = 1'b0;
    n_resets++;
  endtask

  task automatic reset_step();
    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) begin
        rst_n <= 1'b1;
        force_cmd = 1'b1;
      end
    end else if (cfg_reset_gap > 0) begin
      reset_timer--;
      if (reset_timer <= 0) begin
        reset_timer = cfg_reset_gap / 2 + int'(urand(cfg_reset_gap));
        start_reset(1 + int'(urand(4)));
      end
    end
  endtask

  // SEQUENCER MODEL: STORE SOURCE
  task automatic feed_step();
    store_ctl <= '0;
    store_ctl.valid <= urand(3) == 0;
    store_ctl.step <= step_t'($urandom);
    for (int r = 0; r < ROWS; r++) store_col[r] <= SLICE_BITS'($urandom);
    crow_rd_data.valid <= urand(4) == 0;
    crow_rd_data.store <= 1'b0;
    crow_rd_data.row   <= row_idx_t'($urandom);
    crow_rd_data.data  <= random_row();
    if (!feed_active) return;

    if (feed_op.tile < TILE_C0) begin
      store_ctl.valid <= 1'b1;
      store_ctl.store <= 1'b1;
      store_ctl.step  <= step_t'(feed_idx);
      for (int r = 0; r < ROWS; r++)
      store_col[r] <= feed_op.data[r][SLICE_BITS*feed_idx+:SLICE_BITS];
    end else begin
      crow_rd_data.valid <= 1'b1;
      crow_rd_data.store <= 1'b1;
      crow_rd_data.row   <= row_idx_t'(feed_perm[feed_idx]);
      crow_rd_data.data  <= feed_op.data[feed_perm[feed_idx]];
    end
    feed_idx++;
    if (feed_idx == STEPS) feed_active = 1'b0;
  endtask

  // SEQUENCER MODEL: COMMANDS AND TRAP
  task automatic send(op_c op);
    op.id  = next_id;
    op.seq = next_seq;
    next_id++;
    next_seq++;
    op.accepted = 0;
    op.fault_ordinal = 0;
    op.fault_cycle = -1;
    for (int r = 0; r < ROWS; r++) begin
      op.responded[r] = 1'b0;
      op.faulted[r] = 1'b0;
      op.written[r] = 1'b0;
      op.cause[r] = '0;
    end
    if (!op.write) begin
      for (int r = op.start; r < ROWS; r++) op.data[r] = ref_read(op.row_addr(r));
    end
    for (int r = op.start; r < ROWS; r++) begin
      exp_op_q.push_back(op);
      exp_row_q.push_back(r);
    end
    live_id[op.id] = op;
    live_tile[op.tile] = op;
    live_count++;
    if (op.write) begin
      live_stores++;
      last_store = op;
      store_drained_at = -1;
      feed_op = op;
      feed_active = 1'b1;
      feed_idx = 0;
      for (int r = 0; r < ROWS; r++) feed_perm[r] = r;
      feed_perm.shuffle();
    end
    mem_cmd.valid <= 1'b1;
    mem_cmd.write <= op.write;
    mem_cmd.id <= op.id;
    mem_cmd.tile <= op.tile;
    mem_cmd.base <= op.base;
    mem_cmd.stride <= op.stride;
    mem_cmd.start_row <= row_idx_t'(op.start);
  endtask

  task automatic do_trap();
    op_c oldest = null;
    int  low;
    if (fault_seen_count != fault_delivered) fail("fault responses without fault_seen at the trap");
    foreach (faulted_q[i]) begin
      if (oldest == null || faulted_q[i].seq < oldest.seq) oldest = faulted_q[i];
    end
    if (oldest == null) fail("freeze with no faulted op");
    low = oldest.lowest_fault();
    if (!fault_rec.valid || fault_rec.id != oldest.id || fault_rec.write != oldest.write ||
        fault_rec.tile != oldest.tile || int'(fault_rec.row) != low ||
        fault_rec.cause != oldest.cause[low]) begin
      fail($sformatf(
           "fault record id %0d row %0d, expected op %0d row %0d",
           fault_rec.id,
           fault_rec.row,
           oldest.id,
           low
           ));
    end
    trap <= 1'b1;
    trap_check = 2;
    n_traps++;

    // replay oldest first, ahead of everything else
    faulted_q.sort(x) with (x.seq);
    for (int i = faulted_q.size() - 1; i >= 0; i--) tmpl_q.push_front(replay_of(faulted_q[i]));
    faulted_q.delete();
    fault_id_seen.delete();
    frozen = 1'b0;
    last_progress = cyc;
  endtask

  task automatic seq_step();
    op_c op;
    bit  ok;
    mem_cmd <= '0;
    mem_cmd.base <= random_addr();
    trap <= 1'b0;
    if (reset_left > 0) return;

    if (frozen) begin
      if (live_count == 0 && trap_check == 0) do_trap();
      return;
    end
    if (trap_check > 0) return;
    if (!force_cmd && urand(100) >= cfg_issue_pct) return;

    if (tmpl_q.size() == 0 && next_op == null && cmds_left > 0 && ctx_free && urand(
            100
        ) < cfg_reserved_pct) begin
      mem_cmd.valid <= 1'b1;
      mem_cmd.tile  <= tile_t'(N_TILES + urand(16 - N_TILES));
      mem_cmd.write <= 1'($urandom);
      n_reserved++;
      return;
    end

    if (tmpl_q.size() == 0 && next_op == null && cmds_left > 0) next_op = random_op();
    op = tmpl_q.size() > 0 ? tmpl_q[0] : next_op;
    if (op == null) return;

    // the sequencer's issue rules for memory ops
    ok = live_count < MEM_IN_FLIGHT && (force_cmd || ctx_free) && live_tile[op.tile] == null &&
        !(op.barrier && live_count > 0);
    // A store also waits for the reads of the previous store, which can outlast
    // that store when it starts at a late row.
    if (op.write) ok = ok && live_count == 0 && !feed_active && (force_cmd || sb_free);
    else ok = ok && live_stores == 0;
    if (!ok) return;

    if (tmpl_q.size() > 0) begin
      void'(tmpl_q.pop_front());
    end else begin
      next_op = null;
      cmds_left--;
    end
    force_cmd = 1'b0;
    send(op);
  endtask

  // CYCLE
  always @(posedge clk) begin
    monitor();
    lsu_step();
    reset_step();
    feed_step();
    seq_step();

    if (cyc > longint'(MAX_CYCLES)) fail("watchdog: cycle limit");
    if ((live_count > 0 || lsu_q.size() > 0 || frozen) && cyc - last_progress > longint'(STALL_CYCLES)) begin
      fail($sformatf("watchdog: no progress with %0d ops live in phase %s", live_count, phase_name
           ));
    end
    cyc++;
  end

  // PHASES
  task automatic run_phase(string name, int ops, int ready_pct, int fault_pm, int store_pct,
                           int issue_pct, int start_rand, int reset_gap, int reserved_pct);
    longint began = cyc;
    phase_name = name;
    cfg_ready_pct = ready_pct;
    cfg_fault_pm = fault_pm;
    cfg_store_pct = store_pct;
    cfg_issue_pct = issue_pct;
    cfg_start_rand = start_rand;
    cfg_reserved_pct = reserved_pct;
    cfg_reset_gap = reset_gap;
    reset_timer = reset_gap;
    cmds_left = ops;
    while (cmds_left > 0 || tmpl_q.size() > 0) @(posedge clk);
    cfg_reset_gap = 0;
    while (live_count > 0 || frozen || trap_check > 0 || lsu_q.size() > 0 || reset_left > 0 ||
           feed_active) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
    if (fault_seen_count != fault_delivered) fail("fault responses without fault_seen");
    $display(
        "phase %-10s %6d cycles, %4d loads, %4d stores, %3d faulted ops, %2d traps, %2d resets",
        name, cyc - began, n_loads, n_stores, n_faults, n_traps, n_resets);
  endtask

  task automatic directed_faults();
    op_c older;
    op_c younger;
    op_c op;

    // fault on row 15 only
    op = new_op(1'b0, 4'd3, region[0], 64'd64, 0);
    op.force_fault[15] = 1'b1;
    op.barrier = 1'b1;
    tmpl_q.push_back(op);

    // the younger op faults first, the older one must win the record
    older = new_op(1'b0, 4'd0, region[1], 64'd128, 0);
    older.force_fault[9] = 1'b1;
    older.force_lat[9] = LAT_MAX;
    older.barrier = 1'b1;
    younger = new_op(1'b0, 4'd1, region[2], 64'd64, 0);
    younger.force_fault[2] = 1'b1;
    younger.force_lat[2] = LAT_MIN;
    tmpl_q.push_back(older);
    tmpl_q.push_back(younger);

    // rows 0 and 12 fault, row 12 answers first
    op = new_op(1'b0, 4'd8, region[3], 64'd192, 0);
    op.force_fault[0] = 1'b1;
    op.force_lat[0] = LAT_MAX;
    op.force_fault[12] = 1'b1;
    op.force_lat[12] = LAT_MIN;
    op.barrier = 1'b1;
    tmpl_q.push_back(op);

    // stores of a C tile and an input tile with faults
    op = new_op(1'b1, 4'd9, region[0] + 64'd8192, 64'd64, 3);
    op.force_fault[5] = 1'b1;
    tmpl_q.push_back(op);
    op = new_op(1'b1, 4'd2, region[1] + 64'd8192, 64'd100, 0);
    op.force_fault[0] = 1'b1;
    op.force_fault[15] = 1'b1;
    tmpl_q.push_back(op);

    // overlapping rows, the highest row must win, read back at the shortest latency
    op = new_op(1'b1, 4'd4, region[2] + 64'd16384, 64'd0, 0);
    tmpl_q.push_back(op);
    op = new_op(1'b1, 4'd10, region[2] + 64'd20000, 64'd32, 2);
    tmpl_q.push_back(op);
    tmpl_q.push_back(new_op(1'b0, 4'd5, region[2] + 64'd16384, 64'd0, 0));
    tmpl_q.push_back(new_op(1'b0, 4'd11, region[2] + 64'd20000, 64'd16, 0));
    for (int i = tmpl_q.size() - 4; i < tmpl_q.size(); i++) begin
      for (int r = 0; r < ROWS; r++) tmpl_q[i].force_lat[r] = LAT_MIN;
    end

    run_phase("directed", 0, 100, 0, 0, 100, 0, 0, 0);
    if (!(younger.fault_cycle >= 0 && older.fault_cycle > younger.fault_cycle)) begin
      fail("directed case did not deliver the younger fault first");
    end
  endtask

  // Three loads arrive back to back after the power-on reset while the LSU holds
  // ready low, so the first row request must wait there unchanged.
  task automatic ready_hold();
    for (int i = 0; i < 3; i++) begin
      tmpl_q.push_back(new_op(1'b0, tile_t'(i), region[i] + 64'h1000, 64'd64, 0));
    end
    n_held = 0;
    hold_left = HOLD_CYCLES;
    run_phase("hold", 0, 100, 0, 0, 100, 0, 0, 0);
    if (n_held < HOLD_CYCLES - 16) fail($sformatf("request held for %0d cycles only", n_held));
  endtask

  initial begin
    real rate;
    cyc = 0;
    last_progress = 0;
    frozen = 1'b0;
    trap_check = 0;
    feed_active = 1'b0;
    fault_delivered = 0;
    fault_seen_count = 0;
    cmds_left = 0;
    reset_timer = 0;
    cfg_reset_gap = 0;
    cfg_fault_pm = 0;
    cfg_store_pct = 0;
    cfg_start_rand = 0;
    cfg_reserved_pct = 0;
    bw_on = 1'b0;
    bw_rows = 0;
    n_loads = 0;
    n_stores = 0;
    n_rows_written = 0;
    n_rows_stored = 0;
    n_faults = 0;
    n_traps = 0;
    n_resets = 0;
    n_reserved = 0;
    req_held = 1'b0;
    hold_left = 0;
    n_held = 0;
    next_id = '0;
    next_seq = 0;
    live_count = 0;
    live_stores = 0;
    store_drained_at = -1;
    force_cmd = 1'b0;
    next_op = null;
    for (int i = 0; i < N_REGIONS; i++) region[i] = random_addr() & ~64'hFFFF;
    foreach (live_tile[t]) live_tile[t] = null;

    rst_n = 1'b0;
    mem_cmd = '0;
    trap = 1'b0;
    store_ctl = '0;
    store_col = '0;
    crow_rd_data = '0;
    mem_req_ready = 1'b0;
    mem_rsp_valid = 1'b0;
    mem_rsp = '0;
    mem_idle = 1'b0;
    need_idle = 1'b1;
    cfg_ready_pct = 100;
    cfg_issue_pct = 0;
    reset_left = 5;

    ready_hold();
    run_phase("basic", 300, 70, 0, 40, 80, 1, 0, 3);
    directed_faults();
    run_phase("faults", 400, 60, 15, 30, 90, 1, 0, 2);
    run_phase("reset", 400, 75, 8, 30, 90, 1, 500, 2);

    bw_on   = 1'b1;
    bw_rows = 0;
    run_phase("bandwidth", 256, 100, 0, 0, 100, 0, 0, 0);
    bw_on = 1'b0;

    rate  = real'(bw_rows) / real'(bw_last - bw_first + 1);
    $display("load bandwidth: %0d rows in %0d cycles, %.3f rows/cycle, %.1f B/cycle", bw_rows,
             bw_last - bw_first + 1, rate, rate * ROW_BYTES);
    $display("checked %0d load rows, %0d stored rows, %0d reserved commands", n_rows_written,
             n_rows_stored, n_reserved);
    if (n_traps < 5 || n_resets < 4) fail("too few traps or resets exercised");
    if (rate < 60.0 / 64.0) fail($sformatf("load bandwidth %.3f rows/cycle below 60/64", rate));
    $display("RESULT: PASS tb_ldst");
    $finish;
  end

endmodule
