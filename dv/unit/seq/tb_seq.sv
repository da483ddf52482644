// Unit testbench of the sequencer with the CSR block, an LSU stand-in and a reference of the issue rules.
module tb_seq;
  import mxu_pkg::*;
  import mxu_spec_pkg::*;

  localparam longint MAX_CYCLES = 80000;
  localparam int STALL_LIMIT = 800;
  localparam longint NEVER = -1000;
  localparam int LAST_STEP = STEPS - 1;

  typedef enum int {
    MODEL_RUN,
    MODEL_WAIT,
    MODEL_TRAP,
    MODEL_HELD
  } model_freeze_e;

  typedef struct {
    uop_t uop;
    bit   flush_next;  // flush in the cycle after the transfer
  } offer_t;

  typedef struct {
    longint  at;
    c_tile_t c_tile;
    fmt_e    fmt;
  } drain_plan_t;

  typedef struct {
    longint    at;
    id_t       id;
    bit        csr;
    csr_data_t data;
  } result_plan_t;

  typedef struct {
    id_t      id;
    bit       write;
    tile_t    tile;
    longint   order;
    longint   done_at;
    bit       fault;
    longint   fault_at;
    bit       fault_shown;
    row_idx_t row;
    cause_t   cause;
  } lsu_op_t;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  logic       tb_valid = 1'b0;
  uop_t       tb_uop = '0;
  logic       tb_flush = 1'b0;
  logic       uop_ready;
  logic       issued_valid;
  id_t        issued_id;
  logic       trap_valid;
  id_t        trap_id;
  logic       result_valid;
  id_t        result_id;
  logic       result_csr;
  logic       idle;
  arr_ctl_t   arr_ctl;
  drain_t     drain;
  drain_t     drain_next;
  czero_t     czero;
  crow_rd_t   crow_rd;
  mem_cmd_t   mem_cmd;
  logic       ctx_free;
  logic       sb_free;
  mem_cpl_t   mem_cpl = '0;
  logic       fault_seen = 1'b0;
  logic       mem_busy = 1'b0;
  fault_rec_t fault_rec = '0;
  csr_cmd_t   csr_cmd;
  status_t    status;
  csr_data_t  csr_rdata;
  fflags_t    fflags_set = '0;
  logic       gate_en;

  mxu_seq #(
      .ROWS(ROWS)
  ) u_seq (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_uop_valid   (tb_valid),
      .o_uop_ready   (uop_ready),
      .i_uop         (tb_uop),
      .i_flush       (tb_flush),
      .o_issued_valid(issued_valid),
      .o_issued_id   (issued_id),
      .o_trap_valid  (trap_valid),
      .o_trap_id     (trap_id),
      .o_result_valid(result_valid),
      .o_result_id   (result_id),
      .o_result_csr  (result_csr),
      .o_idle        (idle),
      .o_arr_ctl     (arr_ctl),
      .o_drain       (drain),
      .o_drain_next  (drain_next),
      .o_czero       (czero),
      .o_crow_rd     (crow_rd),
      .o_mem_cmd     (mem_cmd),
      .i_ctx_free    (ctx_free),
      .i_sb_free     (sb_free),
      .i_mem_cpl     (mem_cpl),
      .i_fault_seen  (fault_seen),
      .i_mem_busy    (mem_busy),
      .i_fault_rec   (fault_rec),
      .o_csr_cmd     (csr_cmd),
      .o_status      (status)
  );

  mxu_csr #(
      .ROWS (ROWS),
      .COLS (COLS),
      .LANES(LANES)
  ) u_csr (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_csr_cmd   (csr_cmd),
      .o_rdata     (csr_rdata),
      .i_fflags_set(fflags_set),
      .i_trap      (trap_valid),
      .i_fault_rec (fault_rec),
      .i_status    (status),
      .o_gate_en   (gate_en)
  );

  // KNOBS
  bit          random_traffic = 0;
  int          offer_rate = 70;  // percent of cycles with a new random op
  int          mma_share = 45;  // percent of random ops that are MMAs
  int          latency_min = 6;
  int          latency_max = 6;
  int          fault_rate = 0;  // per mille of memory ops
  bit          force_fault = 0;  // the next memory op faults
  int          busy_tail_min = 0;
  int          busy_tail_max = 0;
  int          ctx_stall_rate = 0;  // percent
  int          flush_rate = 0;  // per mille of cycles
  int          trap_cycle_flush_rate = 0;  // percent of traps
  int          wait_flush_rate = 0;  // percent of cycles spent waiting for the trap
  bit          auto_flush = 1;  // flush a while after each trap
  int          fflags_rate = 0;  // percent
  int          fflags_write_rate = 50;  // percent of FFLAGS writes met by a set pulse
  longint      flush_at = NEVER;

  // RECORDS FOR DIRECTED CHECKS
  longint      cycle = 0;
  longint      issued_at                                                              [int];
  longint      transfer_at                                                            [int];
  longint      cpl_at                                                                 [int];
  bit          chain_start_of                                                         [int];
  drain_plan_t drain_log                                                              [$];
  longint      trap_log                                                               [$];
  id_t         trap_id_log                                                            [$];
  longint      busy_last = NEVER;
  longint      release_cycle = NEVER;  // first cycle after the last reset
  bit          reset_seen = 0;
  offer_t      send_queue                                                             [$];

  // COVERAGE COUNTERS
  int          count_issue = 0;
  int          count_chain = 0;
  int          count_drain = 0;
  int          count_trap = 0;
  int          count_flush = 0;
  int          count_flush_cancel = 0;
  int          count_flush_wait = 0;
  int          count_flush_trap_cycle = 0;
  int          count_discard = 0;
  int          count_war_exact = 0;
  int          count_latency_exact = 0;
  int          count_csrr = 0;
  int          count_store_c = 0;
  int          count_store_in = 0;
  int          count_nop = 0;
  int          count_fault = 0;
  int          count_reset = 0;
  int          count_flags_meet_write = 0;

  function automatic void fail(string reason);
    $display("RESULT: FAIL tb_seq %s at cycle %0d", reason, cycle);
    $fatal(1, "tb_seq failed");
  endfunction

  // REFERENCE MODEL
  // The issue rules are written with absolute cycle numbers. A decision made in
  // cycle x issues in x+1 and sees the completions of cycle x-1 and earlier.
  uop_t                model_queue                         [         $];
  longint              arr_issue;
  bit                  arr_is_mma;
  c_tile_t             arr_c_tile;
  arr_ctl_t            arr_fields;
  longint              mma_issue                           [ N_C_TILES];
  longint              read_end                            [N_IN_TILES];
  bit                  load_pend                           [   N_TILES];
  bit                  store_pend;
  tile_t               store_tile;
  longint              crow_issue;
  bit                  crow_store;
  c_tile_t             crow_c_tile;
  row_idx_t            crow_row;
  drain_plan_t         drain_plan                          [         $];
  model_freeze_e       model_freeze;
  longint              issue_at;
  uop_t                issue_uop;
  result_plan_t        result_plan                         [         $];
  longint              trap_at;
  id_t                 trap_id_model;
  bit                  discarded                           [       256];
  longint              last_progress;
  bit                  csr_gate;
  logic          [2:0] csr_flags;  // NX, OF, NV from bit 0
  fault_rec_t          csr_fault;

  function automatic void model_reset();
    model_queue.delete();
    arr_issue  = NEVER;
    arr_is_mma = 0;
    arr_c_tile = '0;
    arr_fields = '0;
    foreach (mma_issue[c]) mma_issue[c] = NEVER;
    foreach (read_end[t]) read_end[t] = NEVER;
    foreach (load_pend[t]) load_pend[t] = 0;
    store_pend = 0;
    store_tile = '0;
    crow_issue = NEVER;
    crow_store = 0;
    drain_plan.delete();
    model_freeze = MODEL_RUN;
    issue_at = NEVER;
    result_plan.delete();
    trap_at   = NEVER;
    csr_gate  = 0;
    csr_flags = '0;
    csr_fault = '0;
  endfunction

  function automatic bit tile_ok(tile_t tile);
    return tile < tile_t'(N_TILES);
  endfunction

  function automatic bit tile_is_c(tile_t tile);
    return tile >= TILE_C0 && tile < tile_t'(N_TILES);
  endfunction

  function automatic bit is_int(fmt_e fmt);
    return fmt == FMT_INT8 || fmt == FMT_INT4;
  endfunction

  function automatic bit any_load_pend();
    foreach (load_pend[t]) if (load_pend[t]) return 1;
    return 0;
  endfunction

  function automatic bit memory_op(uop_t u);
    return (u.op == OP_LOAD || u.op == OP_STORE) && tile_ok(u.tile);
  endfunction

  function automatic bit crow_free_at(longint t);
    return !(crow_store && t <= crow_issue + ROWS - 1);
  endfunction

  function automatic bit c_written_by(int c, longint t);
    return t >= mma_issue[c] + MMA_TO_C_READABLE;
  endfunction

  function automatic bit may_issue(uop_t u, longint t, bit ctx, bit sb, bit busy);
    int c;
    int c_tile_index;
    c = (u.op == OP_LOAD || u.op == OP_STORE) ? int'(u.tile) - int'(TILE_C0) : int'(u.c_tile);
    c_tile_index = int'(TILE_C0) + c;
    case (u.op)
      OP_MMA:
      return t >= arr_issue + STEPS && !load_pend[u.a_tile] && !load_pend[u.b_tile] &&
          !load_pend[c_tile_index] && !(store_pend && store_tile == tile_t'(c_tile_index));
      OP_LOAD: begin
        if (!tile_ok(u.tile)) return 1;
        if (!ctx || store_pend || load_pend[u.tile]) return 0;
        if (tile_is_c(u.tile)) return c_written_by(c, t);
        return t >= read_end[u.tile];
      end
      OP_STORE: begin
        if (!tile_ok(u.tile)) return 1;
        if (!ctx || !sb || store_pend || any_load_pend()) return 0;
        if (tile_is_c(u.tile)) return c_written_by(c, t) && crow_free_at(t);
        return t >= arr_issue + STEPS;
      end
      OP_ZERO:
      return c_written_by(
          c, t
      ) && !load_pend[c_tile_index] && !(store_pend && store_tile == tile_t'(c_tile_index));
      OP_READC: return c_written_by(c, t) && !load_pend[c_tile_index] && crow_free_at(t);
      OP_CSRR, OP_CSRW: begin
        for (int k = 0; k < N_C_TILES; k++) if (!c_written_by(k, t)) return 0;
        return !any_load_pend() && !store_pend && !busy;
      end
      default: return 1;
    endcase
  endfunction

  function automatic void model_issue(uop_t u, longint t);
    bit chain;
    issue_at  = t;
    issue_uop = u;
    count_issue++;
    last_progress = t;
    case (u.op)
      OP_MMA: begin
        chain = is_int(u.fmt) && arr_is_mma && arr_issue == t - STEPS && arr_c_tile == u.c_tile &&
            arr_fields.fmt == u.fmt;
        if (chain) begin
          count_chain++;
          for (int k = drain_plan.size() - 1; k >= 0; k--) begin
            if (drain_plan[k].at == arr_issue + DRAIN_BEAT0) drain_plan.delete(k);
          end
        end
        drain_plan.push_back('{at: t + DRAIN_BEAT0, c_tile: u.c_tile, fmt: u.fmt});
        arr_issue              = t;
        arr_is_mma             = 1;
        arr_c_tile             = u.c_tile;
        arr_fields             = '0;
        arr_fields.valid       = 1;
        arr_fields.a_tile      = u.a_tile;
        arr_fields.b_tile      = u.b_tile;
        arr_fields.fmt         = u.fmt;
        arr_fields.a_signed    = u.a_signed;
        arr_fields.b_signed    = u.b_signed;
        arr_fields.chain_start = !chain;
        mma_issue[u.c_tile]    = t;
        read_end[u.a_tile]     = t + LAST_STEP;
        read_end[u.b_tile]     = t + LAST_STEP;
      end
      OP_LOAD: begin
        if (!tile_ok(u.tile)) count_nop++;
        else begin
          if (!tile_is_c(u.tile) && t == read_end[u.tile]) count_war_exact++;
          if (tile_is_c(u.tile) && t == mma_issue[u.tile-TILE_C0] + MMA_TO_C_READABLE)
            count_latency_exact++;
          load_pend[u.tile] = 1;
        end
      end
      OP_STORE: begin
        if (!tile_ok(u.tile)) count_nop++;
        else begin
          store_pend = 1;
          store_tile = u.tile;
          if (tile_is_c(u.tile)) begin
            count_store_c++;
            if (t == mma_issue[u.tile-TILE_C0] + MMA_TO_C_READABLE) count_latency_exact++;
            crow_issue  = t;
            crow_store  = 1;
            crow_c_tile = c_tile_t'(u.tile - TILE_C0);
          end else begin
            count_store_in++;
            arr_issue              = t;
            arr_is_mma             = 0;
            arr_fields             = '0;
            arr_fields.valid       = 1;
            arr_fields.store       = 1;
            arr_fields.a_tile      = in_tile_t'(u.tile);
            arr_fields.b_tile      = in_tile_t'(u.tile);
            arr_fields.fmt         = FMT_INT8;
            arr_fields.chain_start = 1;
          end
        end
      end
      OP_READC: begin
        if (t == mma_issue[u.c_tile] + MMA_TO_C_READABLE) count_latency_exact++;
        crow_issue  = t;
        crow_store  = 0;
        crow_c_tile = u.c_tile;
        crow_row    = u.row;
        result_plan.push_back('{at: t + ISSUE_TO_RESULT, id: u.id, csr: 0, data: '0});
      end
      OP_CSRR: begin
        count_csrr++;
        result_plan.push_back('{at: t + ISSUE_TO_RESULT, id: u.id, csr: 1, data: '0});
      end
      OP_ZERO, OP_CSRW: ;
      default: count_nop++;
    endcase
  endfunction

  function automatic bit model_idle(longint x);
    if (model_queue.size() != 0 || issue_at == x) return 0;
    if (result_plan.size() > 0 && result_plan[0].at == x) return 0;
    if (any_load_pend() || store_pend) return 0;
    if (model_freeze == MODEL_WAIT || model_freeze == MODEL_TRAP) return 0;
    for (int c = 0; c < N_C_TILES; c++) if (!c_written_by(c, x)) return 0;
    return 1;
  endfunction

  function automatic csr_data_t csr_model_read(csr_addr_t addr, status_t st);
    csr_data_t value;
    value = '0;
    case (addr)
      12'h000: value = {8'(LANES), 8'(COLS), 8'(ROWS), 8'h10};
      12'h001: value[0] = csr_gate;
      12'h002: value[2:0] = csr_flags;
      12'h003: value[3:0] = csr_fault.row;
      12'h004: begin
        value[7:0]   = csr_fault.id;
        value[11:8]  = csr_fault.tile;
        value[12]    = csr_fault.write;
        value[13]    = csr_fault.valid;
        value[19:16] = csr_fault.cause;
      end
      12'h005: begin
        value[3:0] = st.queue_count;
        value[4]   = st.busy;
        value[5]   = st.freeze;
      end
      default: value = '0;
    endcase
    return value;
  endfunction

  // CHECK OF EVERY OUTPUT AGAINST THE MODEL
  task automatic check_outputs(longint x);
    arr_ctl_t arr_expected;
    crow_rd_t crow_expected;
    mem_cmd_t mem_expected;
    status_t  status_expected;
    bit       expected;
    bit       idle_expected;

    idle_expected = model_idle(x);
    if (uop_ready !== (rst_n && model_queue.size() < QUEUE_MICRO_OPS)) fail("o_uop_ready");

    expected = issue_at == x && rst_n;
    if (issued_valid !== expected)
      fail($sformatf("issued valid %0d, expected %0d", issued_valid, expected));
    if (expected && issued_id !== issue_uop.id) fail("issued id");
    if (issued_valid && discarded[issued_id])
      fail($sformatf("discarded op %0d reported", issued_id));

    arr_expected = '0;
    if (x >= arr_issue && x <= arr_issue + LAST_STEP) begin
      arr_expected      = arr_fields;
      arr_expected.step = step_t'(x - arr_issue);
    end
    if (arr_ctl.valid !== arr_expected.valid || (arr_expected.valid && arr_ctl !== arr_expected))
      fail($sformatf("arr_ctl %h, expected %h", arr_ctl, arr_expected));
    if (arr_ctl.valid && arr_ctl.step == '0 && !arr_ctl.store)
      chain_start_of[int'(issued_id)] = arr_ctl.chain_start;

    crow_expected = '0;
    if (crow_store && x >= crow_issue && x <= crow_issue + ROWS - 1) begin
      crow_expected = '{
          valid: 1,
          store: 1,
          c_tile: crow_c_tile,
          row: row_idx_t'(x - crow_issue)
      };
    end else if (!crow_store && x == crow_issue) begin
      crow_expected = '{valid: 1, store: 0, c_tile: crow_c_tile, row: crow_row};
    end
    if (crow_rd.valid !== crow_expected.valid || (crow_expected.valid && crow_rd !== crow_expected))
      fail("crow_rd");

    expected = drain_plan.size() > 0 && drain_plan[0].at == x;
    if (drain.valid !== expected)
      fail($sformatf("drain valid %0d, expected %0d", drain.valid, expected));
    if (expected) begin
      if (drain.c_tile !== drain_plan[0].c_tile || drain.fmt !== drain_plan[0].fmt)
        fail("drain fields");
      drain_log.push_back(drain_plan[0]);
      count_drain++;
      void'(drain_plan.pop_front());
    end

    expected = drain_plan.size() > 0 && drain_plan[0].at == x + 1;
    if (drain_next.valid !== expected)
      fail($sformatf("drain_next valid %0d, expected %0d", drain_next.valid, expected));
    if (expected && (drain_next.c_tile !== drain_plan[0].c_tile
                     || drain_next.fmt !== drain_plan[0].fmt))
      fail("drain_next fields");

    expected = issue_at == x && memory_op(issue_uop);
    if (mem_cmd.valid !== expected) fail("mem_cmd valid");
    if (expected) begin
      mem_expected = '{
          valid: 1,
          write: issue_uop.op == OP_STORE,
          id: issue_uop.id,
          tile: issue_uop.tile,
          base: issue_uop.base,
          stride: issue_uop.stride,
          start_row: issue_uop.row
      };
      if (mem_cmd !== mem_expected) fail("mem_cmd fields");
    end

    expected = issue_at == x && issue_uop.op == OP_ZERO;
    if (czero.valid !== expected || (expected && czero.c_tile !== issue_uop.c_tile)) fail("czero");

    expected = issue_at == x && (issue_uop.op == OP_CSRR || issue_uop.op == OP_CSRW);
    if (csr_cmd.valid !== expected) fail("csr_cmd valid");
    if (expected && (csr_cmd.write !== (issue_uop.op == OP_CSRW) || csr_cmd.id !== issue_uop.id ||
                     csr_cmd.addr !== issue_uop.csr_addr || csr_cmd.wdata !== issue_uop.csr_wdata))
      fail("csr_cmd fields");

    expected = result_plan.size() > 0 && result_plan[0].at == x && rst_n;
    if (result_valid !== expected)
      fail($sformatf("result valid %0d, expected %0d", result_valid, expected));
    if (expected) begin
      if (result_id !== result_plan[0].id || result_csr !== result_plan[0].csr) fail("result id");
      if (result_plan[0].csr && csr_rdata !== result_plan[0].data)
        fail($sformatf("CSR read %h, expected %h", csr_rdata, result_plan[0].data));
      void'(result_plan.pop_front());
    end

    expected = trap_at == x && rst_n;
    if (trap_valid !== expected)
      fail($sformatf("trap valid %0d, expected %0d", trap_valid, expected));
    if (expected && trap_id !== trap_id_model) fail("trap id");

    status_expected = '{
        queue_count: 4'(model_queue.size()),
        busy: !idle_expected,
        freeze: model_freeze != MODEL_RUN
    };
    if (idle !== idle_expected) fail($sformatf("idle %0d, expected %0d", idle, idle_expected));
    if (status !== status_expected)
      fail($sformatf("status %h, expected %h", status, status_expected));
    if (gate_en !== csr_gate) fail("gate enable");

    if (issue_at == x && issue_uop.op == OP_CSRR)
      result_plan[$].data = csr_model_read(issue_uop.csr_addr, status_expected);
  endtask

  // MODEL STEP AT THE END OF CYCLE x
  task automatic model_step(longint x);
    bit head_ok;
    bit transfer;

    // CSR effects of cycle x
    if (issue_at == x && issue_uop.op == OP_CSRW) begin
      if (issue_uop.csr_addr == 12'h001) csr_gate = issue_uop.csr_wdata[0];
    end
    if (issue_at == x && issue_uop.op == OP_CSRW && issue_uop.csr_addr == 12'h002)
      csr_flags = issue_uop.csr_wdata[2:0] | {fflags_set.invalid, fflags_set.overflow, fflags_set.inexact};
    else csr_flags = csr_flags | {fflags_set.invalid, fflags_set.overflow, fflags_set.inexact};
    if (trap_at == x) csr_fault = fault_rec;

    // issue decision, made with the state at the start of x
    head_ok = model_queue.size() > 0 && model_freeze == MODEL_RUN && !fault_seen &&
        may_issue(model_queue[0], x + 1, ctx_free, sb_free, mem_busy);
    if (head_ok && tb_flush) count_flush_cancel++;

    // fault freeze
    case (model_freeze)
      MODEL_RUN:  if (fault_seen) model_freeze = MODEL_WAIT;
      MODEL_WAIT: begin
        if (tb_flush) count_flush_wait++;
        if (!mem_busy && !(issue_at == x && memory_op(issue_uop))) begin
          model_freeze  = MODEL_TRAP;
          trap_at       = x + 1;
          trap_id_model = fault_rec.id;
        end
      end
      MODEL_TRAP: begin
        if (tb_flush) count_flush_trap_cycle++;
        model_freeze = MODEL_HELD;
      end
      MODEL_HELD: if (tb_flush) model_freeze = MODEL_RUN;
      default:    ;
    endcase

    if (head_ok && !tb_flush) model_issue(model_queue.pop_front(), x + 1);

    // completions of cycle x
    if (mem_cpl.valid && !mem_cpl.write) load_pend[mem_cpl.tile] = 0;
    if (mem_cpl.valid && mem_cpl.write) store_pend = 0;

    // flush and push
    transfer = tb_valid && uop_ready && !tb_flush;
    if (tb_flush) begin
      count_flush++;
      foreach (model_queue[k]) begin
        discarded[model_queue[k].id] = 1;
        count_discard++;
      end
      if (tb_valid) begin
        discarded[tb_uop.id] = 1;
        count_discard++;
      end
      model_queue.delete();
    end
    if (transfer) begin
      model_queue.push_back(tb_uop);
      discarded[tb_uop.id] = 0;
      transfer_at[int'(tb_uop.id)] = x;
    end
  endtask

  // LSU STAND-IN
  lsu_op_t lsu_ops                                                                      [$];
  longint  lsu_order = 0;
  longint  busy_tail_end = NEVER;
  longint  store_buffer_end = NEVER;
  int      contexts_used_r = 0;  // ops accepted before this cycle and not yet completed
  bit      ctx_stall_r = 0;
  bit      store_buffer_busy_r = 0;
  longint  fault_rec_order = 0;

  // Every input of the unit changes through a nonblocking assignment, so the
  // unit samples the value of the cycle that ends.
  assign ctx_free = ((contexts_used_r + int'(mem_cmd.valid)) < N_CTX) && !ctx_stall_r;
  assign sb_free  = !store_buffer_busy_r && !(mem_cmd.valid && mem_cmd.write);

  task automatic lsu_step(longint x);
    lsu_op_t    op;
    int         latency;
    int         done_index;
    mem_cpl_t   cpl_next;
    fault_rec_t rec_next;
    bit         seen_next;

    if (!rst_n) begin
      lsu_ops.delete();
      mem_cpl             <= '0;
      fault_seen          <= 1'b0;
      fault_rec           <= '0;
      mem_busy            <= 1'b0;
      contexts_used_r     <= 0;
      ctx_stall_r         <= 0;
      store_buffer_busy_r <= 0;
      busy_tail_end    = NEVER;
      store_buffer_end = NEVER;
      return;
    end

    if (mem_cmd.valid) begin
      latency = $urandom_range(latency_min, latency_max);
      op = '{
          id: mem_cmd.id,
          write: mem_cmd.write,
          tile: mem_cmd.tile,
          order: lsu_order,
          done_at: x + latency,
          fault: 0,
          fault_at: 0,
          fault_shown: 0,
          row: '0,
          cause: '0
      };
      lsu_order++;
      if (mem_cmd.write) begin
        store_buffer_end = x + ROWS + $urandom_range(0, 6);
        if (op.done_at <= store_buffer_end) op.done_at = store_buffer_end + 1;
      end
      if (force_fault || $urandom_range(0, 999) < fault_rate) begin
        force_fault = 0;
        count_fault++;
        op.fault    = 1;
        op.fault_at = op.done_at - $urandom_range(0, 3);
        if (op.fault_at <= x) op.fault_at = x + 1;
        op.row   = row_idx_t'($urandom_range(int'(mem_cmd.start_row), ROWS - 1));
        op.cause = cause_t'($urandom_range(1, 15));
      end
      lsu_ops.push_back(op);
    end

    // one fault pulse for each faulted op, the record cleared by the trap pulse
    seen_next = 0;
    rec_next  = fault_rec;
    if (trap_valid) rec_next = '0;
    foreach (lsu_ops[k]) begin
      if (lsu_ops[k].fault && !lsu_ops[k].fault_shown && lsu_ops[k].fault_at <= x + 1) begin
        lsu_ops[k].fault_shown = 1;
        seen_next = 1;
        if (!rec_next.valid || lsu_ops[k].order < fault_rec_order) begin
          rec_next = '{
              valid: 1,
              id: lsu_ops[k].id,
              write: lsu_ops[k].write,
              tile: lsu_ops[k].tile,
              row: lsu_ops[k].row,
              cause: lsu_ops[k].cause
          };
          fault_rec_order = lsu_ops[k].order;
        end
      end
    end
    fault_seen <= seen_next;
    fault_rec <= rec_next;

    // one completion in x+1 at most, in any order
    contexts_used_r <= lsu_ops.size();
    mem_busy <= lsu_ops.size() > 0 || x + 1 <= busy_tail_end;
    done_index = -1;
    foreach (lsu_ops[k]) begin
      if (done_index < 0 && lsu_ops[k].done_at <= x + 1) done_index = k;
    end
    cpl_next = '0;
    if (done_index >= 0) begin
      op                    = lsu_ops[done_index];
      cpl_next.valid        = 1;
      cpl_next.write        = op.write;
      cpl_next.tile         = op.tile;
      cpl_next.report.id    = op.id;
      cpl_next.report.fault = op.fault;
      cpl_next.report.row   = op.fault ? op.row : '0;
      cpl_next.report.cause = op.fault ? op.cause : '0;
      cpl_at[int'(op.id)]   = x + 1;
      lsu_ops.delete(done_index);
      busy_tail_end = x + 1 + $urandom_range(busy_tail_min, busy_tail_max);
    end
    mem_cpl <= cpl_next;
    store_buffer_busy_r <= x + 1 <= store_buffer_end;
    ctx_stall_r <= $urandom_range(0, 99) < ctx_stall_rate;
  endtask

  // CORE STAND-IN
  offer_t  offer;
  bit      offer_valid = 0;
  id_t     next_id = 8'h80;
  c_tile_t last_c_tile = '0;
  fmt_e    last_fmt = FMT_INT8;

  function automatic uop_t random_uop();
    uop_t u;
    int   pick;
    u           = '0;
    u.id        = next_id;
    next_id     = next_id + 1;
    u.base      = {$urandom, $urandom};
    u.stride    = {$urandom, $urandom};
    u.row       = row_idx_t'($urandom_range(0, ROWS - 1));
    u.csr_wdata = $urandom;
    if ($urandom_range(0, 99) < mma_share) begin
      u.op = OP_MMA;
      if ($urandom_range(0, 99) < 55) begin
        u.c_tile = last_c_tile;
        u.fmt    = last_fmt;
      end else begin
        u.c_tile = c_tile_t'($urandom_range(0, N_C_TILES - 1));
        u.fmt    = fmt_e'($urandom_range(0, 3));
      end
      last_c_tile = u.c_tile;
      last_fmt    = u.fmt;
      u.a_tile    = in_tile_t'($urandom_range(0, N_IN_TILES - 1));
      u.b_tile    = in_tile_t'($urandom_range(0, N_IN_TILES - 1));
      u.a_signed  = 1'($urandom_range(0, 1));
      u.b_signed  = 1'($urandom_range(0, 1));
      return u;
    end
    pick = $urandom_range(0, 99);
    u.c_tile = c_tile_t'($urandom_range(0, N_C_TILES - 1));
    u.tile = tile_t
        '($urandom_range(0, 99) < 5 ? $urandom_range(N_TILES, 15) : $urandom_range(0, N_TILES - 1));
    if (pick < 30) u.op = OP_LOAD;
    else if (pick < 45) u.op = OP_STORE;
    else if (pick < 57) u.op = OP_ZERO;
    else if (pick < 72) u.op = OP_READC;
    else if (pick < 82) begin
      u.op       = OP_CSRR;
      u.csr_addr = csr_addr_t'($urandom_range(0, 9) == 0 ? $urandom : $urandom_range(0, 7));
    end else if (pick < 90) begin
      u.op       = OP_CSRW;
      u.csr_addr = csr_addr_t'($urandom_range(0, 7));
    end else u.op = OP_RSVD;
    return u;
  endfunction

  task automatic core_step(longint x);
    bit transfer;
    bit flush_next;
    transfer   = tb_valid && uop_ready && !tb_flush;
    flush_next = 0;
    if (transfer) begin
      flush_next  = offer.flush_next;
      offer_valid = 0;
    end else if (tb_flush && tb_valid) begin
      offer_valid = 0;
    end
    if (!offer_valid) begin
      if (send_queue.size() > 0) begin
        offer       = send_queue.pop_front();
        offer_valid = 1;
      end else if (random_traffic && $urandom_range(0, 99) < offer_rate) begin
        offer.uop        = random_uop();
        offer.flush_next = 0;
        offer_valid      = 1;
      end
    end
    tb_valid <= offer_valid;
    tb_uop   <= offer.uop;

    if (flush_at == x + 1) flush_next = 1;
    if (auto_flush && model_freeze == MODEL_HELD && $urandom_range(0, 3) == 0) flush_next = 1;
    if (trap_at == x + 1 && $urandom_range(0, 99) < trap_cycle_flush_rate) flush_next = 1;
    if (model_freeze == MODEL_WAIT && $urandom_range(0, 99) < wait_flush_rate) flush_next = 1;
    if ($urandom_range(0, 999) < flush_rate) flush_next = 1;
    tb_flush <= flush_next && rst_n;
    if (issue_at == x + 1 && issue_uop.op == OP_CSRW && issue_uop.csr_addr == 12'h002 &&
        $urandom_range(
            0, 99
        ) < fflags_write_rate) begin
      fflags_set <= fflags_t'(3'($urandom_range(1, 7)));
      count_flags_meet_write++;
    end else begin
      fflags_set <= ($urandom_range(0, 99) < fflags_rate) ? fflags_t'(3'($urandom_range(1, 7))) :
          '0;
    end
  endtask

  // PER-CYCLE PROCESS
  always @(posedge clk) begin
    if (cycle > 0) check_outputs(cycle);
    if (issued_valid) issued_at[int'(issued_id)] = cycle;
    if (trap_valid) begin
      trap_log.push_back(cycle);
      trap_id_log.push_back(trap_id);
      count_trap++;
    end
    if (mem_busy) busy_last = cycle;
    if (rst_n && !reset_seen) release_cycle = cycle;
    reset_seen = rst_n;
    if (!rst_n) model_reset();
    else model_step(cycle);
    lsu_step(cycle);
    core_step(cycle);

    // progress watchdog
    if (!rst_n || model_queue.size() == 0 || issue_at == cycle + 1) last_progress = cycle;
    if (cycle - last_progress > STALL_LIMIT) fail("no issue progress");
    if (cycle >= MAX_CYCLES) fail("cycle watchdog");
    cycle++;
  end

  // DIRECTED HELPERS
  function automatic uop_t make_uop(int id, op_e op);
    uop_t u;
    u        = '0;
    u.id     = id_t'(id);
    u.op     = op;
    u.base   = 64'h1000 * id;
    u.stride = 64'h40;
    return u;
  endfunction

  function automatic uop_t mma(int id, int c, int a, int b, fmt_e fmt, bit a_signed = 0,
                               bit b_signed = 0);
    uop_t u;
    u          = make_uop(id, OP_MMA);
    u.c_tile   = c_tile_t'(c);
    u.a_tile   = in_tile_t'(a);
    u.b_tile   = in_tile_t'(b);
    u.fmt      = fmt;
    u.a_signed = a_signed;
    u.b_signed = b_signed;
    return u;
  endfunction

  function automatic uop_t memory(int id, op_e op, int tile);
    uop_t u;
    u      = make_uop(id, op);
    u.tile = tile_t'(tile);
    return u;
  endfunction

  function automatic uop_t c_op(int id, op_e op, int c, int row = 0);
    uop_t u;
    u        = make_uop(id, op);
    u.c_tile = c_tile_t'(c);
    u.row    = row_idx_t'(row);
    return u;
  endfunction

  function automatic uop_t csr_op(int id, op_e op, int addr, int data = 0);
    uop_t u;
    u           = make_uop(id, op);
    u.csr_addr  = csr_addr_t'(addr);
    u.csr_wdata = csr_data_t'(data);
    return u;
  endfunction

  task automatic send(uop_t u, bit flush_next = 0);
    send_queue.push_back('{uop: u, flush_next: flush_next});
  endtask

  task automatic wait_idle(string name);
    int quiet;
    quiet = 0;
    for (int k = 0; k < 4000 && quiet < 4; k++) begin
      @(posedge clk);
      if (idle && send_queue.size() == 0 && !offer_valid && !tb_valid) quiet++;
      else quiet = 0;
    end
    if (quiet < 4) fail({name, ": unit never went idle"});
  endtask

  task automatic expect_gap(int older, int younger, int gap, string what);
    if (!issued_at.exists(older) || !issued_at.exists(younger)) fail({what, ": op not issued"});
    else if (issued_at[younger] - issued_at[older] != gap)
      fail($sformatf(
           "%s: issued %0d cycles apart, expected %0d",
           what,
           issued_at[younger] - issued_at[older],
           gap
           ));
  endtask

  task automatic expect_not_issued(int id, string what);
    if (issued_at.exists(id)) fail({what, ": discarded op was issued"});
  endtask

  task automatic clear_records();
    issued_at.delete();
    cpl_at.delete();
    chain_start_of.delete();
    drain_log.delete();
    trap_log.delete();
    trap_id_log.delete();
  endtask

  // DIRECTED TESTS
  task automatic test_reset_ready();
    rst_n <= 1'b0;
    send(c_op(1, OP_ZERO, 0));
    repeat (4) @(posedge clk);
    if (tb_valid !== 1'b1) fail("reset: op not offered during reset");
    rst_n <= 1'b1;
    wait_idle("reset");
    if (!transfer_at.exists(1) || transfer_at[1] != release_cycle)
      fail("reset: op not taken in the first cycle after reset");
  endtask

  task automatic test_chain_spacing();
    int expected_drain[$];
    clear_records();
    send(mma(1, 0, 0, 1, FMT_INT8));
    send(mma(2, 0, 2, 3, FMT_INT8, 1, 0));
    send(mma(3, 0, 0, 1, FMT_E4M3));
    send(mma(4, 0, 4, 5, FMT_INT4));
    send(mma(5, 0, 6, 7, FMT_INT8));
    send(mma(6, 0, 6, 7, FMT_INT8, 1, 1));
    send(mma(7, 1, 0, 1, FMT_INT8));
    send(mma(8, 1, 2, 3, FMT_E5M2));
    wait_idle("chain");
    for (int id = 1; id < 8; id++) expect_gap(id, id + 1, STEPS, "back-to-back MMA");
    if (chain_start_of[1] != 1 || chain_start_of[2] != 0 || chain_start_of[3] != 1 ||
        chain_start_of[4] != 1 || chain_start_of[5] != 1 || chain_start_of[6] != 0 ||
        chain_start_of[7] != 1 || chain_start_of[8] != 1)
      fail("chain: chain_start flags");
    // ops 1 and 5 are continued, so they drain nothing
    expected_drain = '{2, 3, 4, 6, 7, 8};
    if (drain_log.size() != expected_drain.size()) fail("chain: drain count");
    foreach (expected_drain[k]) begin
      if (drain_log[k].at != issued_at[expected_drain[k]] + DRAIN_BEAT0)
        fail($sformatf("chain: drain of op %0d misplaced", expected_drain[k]));
    end
  endtask

  task automatic test_latency();
    clear_records();
    send(mma(10, 1, 0, 1, FMT_INT8));
    send(c_op(11, OP_READC, 1, 5));
    send(mma(12, 2, 2, 3, FMT_E5M2));
    send(memory(13, OP_STORE, 10));
    send(mma(14, 3, 4, 5, FMT_INT4));
    send(c_op(15, OP_ZERO, 3));
    send(mma(16, 0, 6, 7, FMT_E4M3));
    send(memory(17, OP_LOAD, 8));
    wait_idle("latency");
    expect_gap(10, 11, MMA_TO_C_READABLE, "READC after MMA");
    expect_gap(12, 13, MMA_TO_C_READABLE, "STORE of C after MMA");
    expect_gap(14, 15, MMA_TO_C_READABLE, "ZERO after MMA");
    expect_gap(16, 17, MMA_TO_C_READABLE, "LOAD of C after MMA");
  endtask

  task automatic test_load_war();
    clear_records();
    latency_min = 10;
    latency_max = 10;
    send(mma(20, 0, 3, 4, FMT_INT8));
    send(memory(21, OP_LOAD, 3));
    send(memory(22, OP_LOAD, 4));
    send(mma(23, 1, 3, 5, FMT_INT8));
    wait_idle("war");
    expect_gap(20, 21, LAST_STEP, "LOAD behind a read");
    expect_gap(21, 22, 1, "second LOAD behind a read");
    if (issued_at[23] <= cpl_at[21]) fail("war: MMA read a tile with a LOAD pending");
  endtask

  task automatic test_memory_order();
    clear_records();
    latency_min = 25;
    latency_max = 25;
    send(memory(30, OP_LOAD, 0));
    send(memory(31, OP_STORE, 1));
    send(memory(32, OP_LOAD, 2));
    send(mma(33, 1, 5, 6, FMT_INT8));
    send(memory(34, OP_STORE, 9));
    wait_idle("memory order");
    if (issued_at[31] <= cpl_at[30]) fail("order: STORE passed an older LOAD");
    if (issued_at[32] <= cpl_at[31]) fail("order: LOAD passed an older STORE");
    if (issued_at[33] >= cpl_at[32]) fail("order: MMA did not pass a pending LOAD");
    if (issued_at[34] <= cpl_at[32] || issued_at[34] < issued_at[33] + MMA_TO_C_READABLE)
      fail("order: STORE of C too early");
  endtask

  task automatic test_flush_decision();
    clear_records();
    latency_min = 6;
    latency_max = 6;
    // flush in the decision cycle of a ready op, with another op offered then
    send(c_op(40, OP_ZERO, 2), 1);
    send(c_op(44, OP_READC, 2, 1));
    wait_idle("flush");
    expect_not_issued(40, "flush in decision cycle");
    expect_not_issued(44, "op offered in the flush cycle");

    // flush in the decision cycle of a chained op: the older op must drain
    send(mma(41, 0, 0, 1, FMT_INT8));
    send(mma(42, 0, 2, 3, FMT_INT8));
    while (!issued_at.exists(41)) @(posedge clk);
    flush_at = issued_at[41] + LAST_STEP;
    wait_idle("flush chain");
    flush_at = NEVER;
    expect_not_issued(42, "flushed chained op");
    if (drain_log.size() != 1 || drain_log[0].at != issued_at[41] + DRAIN_BEAT0)
      fail("flush: older op of a cancelled chain did not drain");
  endtask

  task automatic test_trap();
    longint trap_cycle;
    clear_records();
    auto_flush    = 0;
    latency_min   = 20;
    latency_max   = 20;
    busy_tail_max = 0;
    force_fault   = 1;
    send(memory(50, OP_LOAD, 6));
    send(memory(51, OP_LOAD, 7));
    send(mma(52, 0, 6, 1, FMT_INT8));
    while (!fault_seen) @(posedge clk);
    busy_tail_min = 6;
    busy_tail_max = 6;

    // flush before the trap empties the queue and keeps the freeze
    flush_at = cycle + 2;
    repeat (3) @(posedge clk);
    flush_at = NEVER;
    send(c_op(53, OP_ZERO, 1));
    trap_cycle_flush_rate = 100;
    while (trap_log.size() == 0) begin
      @(posedge clk);
      if (cycle > 4000) fail("trap: no trap");
    end
    trap_cycle = trap_log[0];
    trap_cycle_flush_rate = 0;
    if (trap_cycle != busy_last + 2) fail("trap: not raised right after i_mem_busy fell");
    if (trap_id_log[0] != 50) fail("trap: wrong id");
    expect_not_issued(52, "trap");
    expect_not_issued(53, "trap");

    // a flush in the trap cycle keeps the freeze
    repeat (2) @(posedge clk);
    if (!status.freeze) fail("trap: flush in the trap cycle lifted the freeze");
    send(c_op(54, OP_ZERO, 1));
    repeat (20) @(posedge clk);
    expect_not_issued(54, "held");
    flush_at = cycle + 2;
    repeat (3) @(posedge clk);
    flush_at = NEVER;
    send(c_op(55, OP_ZERO, 1));
    send(csr_op(56, OP_CSRR, 4));
    send(csr_op(57, OP_CSRR, 3));
    wait_idle("trap");
    expect_not_issued(54, "held");
    if (!issued_at.exists(55) || !issued_at.exists(57)) fail("trap: freeze not lifted");
    auto_flush    = 1;
    busy_tail_min = 0;
    busy_tail_max = 0;
  endtask

  task automatic test_csr();
    clear_records();
    fflags_rate = 20;
    fflags_write_rate = 100;
    send(csr_op(60, OP_CSRR, 0));
    send(csr_op(61, OP_CSRW, 1, 32'hffff_ffff));
    send(csr_op(62, OP_CSRR, 1));
    send(csr_op(63, OP_CSRW, 2, 0));
    send(csr_op(64, OP_CSRR, 2));
    send(csr_op(65, OP_CSRW, 5, 32'h3f));
    send(csr_op(66, OP_CSRR, 5));
    send(mma(67, 2, 0, 1, FMT_E5M2));
    send(csr_op(68, OP_CSRR, 2));
    send(csr_op(69, OP_CSRR, 12'h123));
    wait_idle("csr");
    expect_gap(67, 68, MMA_TO_C_READABLE, "CSRR after MMA");
    fflags_rate = 0;
    fflags_write_rate = 50;
  endtask

  task automatic random_segment(int cycles, bit with_reset);
    int reset_point;
    random_traffic = 1;
    reset_point = with_reset ? $urandom_range(cycles / 4, 3 * cycles / 4) : -1;
    for (int k = 0; k < cycles; k++) begin
      @(posedge clk);
      if (k == reset_point) begin
        rst_n <= 1'b0;
        count_reset++;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
      end
    end
    random_traffic = 0;
    wait_idle("random");
  endtask

  initial begin
    model_reset();
    foreach (discarded[k]) discarded[k] = 0;
    repeat (3) @(posedge clk);
    test_reset_ready();
    test_chain_spacing();
    test_latency();
    test_load_war();
    test_memory_order();
    test_flush_decision();
    test_trap();
    test_csr();

    // random traffic, faults and flushes, then a reset in mid-traffic
    latency_min = 4;
    latency_max = 30;
    flush_rate  = 2;
    fflags_rate = 5;
    random_segment(6000, 0);
    fault_rate            = 60;
    wait_flush_rate       = 10;
    flush_rate            = 6;
    busy_tail_max         = 4;
    ctx_stall_rate        = 10;
    trap_cycle_flush_rate = 30;
    random_segment(10000, 1);
    mma_share      = 80;
    fault_rate     = 10;
    ctx_stall_rate = 0;
    random_segment(6000, 1);

    $display("issued %0d, chains %0d, drains %0d, traps %0d, faults %0d, flushes %0d", count_issue,
             count_chain, count_drain, count_trap, count_fault, count_flush);
    $display(
        "cancelled selections %0d, flushes while waiting %0d, in the trap cycle %0d, discarded %0d",
        count_flush_cancel, count_flush_wait, count_flush_trap_cycle, count_discard);
    $display(
        "exact WAR loads %0d, exact 22-cycle reads %0d, CSRR %0d, C stores %0d, input stores %0d, NOPs %0d, resets %0d",
        count_war_exact, count_latency_exact, count_csrr, count_store_c, count_store_in, count_nop,
        count_reset);
    $display("flag set pulses meeting an FFLAGS write %0d", count_flags_meet_write);
    if (count_chain < 20 || count_trap < 5 || count_flush_cancel < 5 || count_flush_wait < 2 ||
        count_flush_trap_cycle < 2 || count_war_exact < 5 || count_latency_exact < 10 ||
        count_store_c < 10 || count_store_in < 10 || count_nop < 10 || count_reset < 2 ||
        count_discard < 20 || count_flags_meet_write < 1)
      fail("coverage of the random traffic too low");
    $display("RESULT: PASS tb_seq");
    $finish;
  end

endmodule
