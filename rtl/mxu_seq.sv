// Sequencer: micro-op queue, tile scoreboard, fixed-slot issue, flush and fault freeze.
module mxu_seq
  import mxu_pkg::*;
#(
    // The parameter shadows the package size so that reduced arrays build.
    /* verilator lint_off VARHIDDEN */
    parameter int ROWS = mxu_pkg::ROWS
    /* verilator lint_on VARHIDDEN */
) (
    input logic i_clk,
    input logic i_rst_n,

    // CORE ISSUE PORT
    input  logic i_uop_valid,
    output logic o_uop_ready,
    input  uop_t i_uop,
    input  logic i_flush,

    // CORE REPORTS
    output logic o_issued_valid,
    output id_t  o_issued_id,
    output logic o_trap_valid,
    output id_t  o_trap_id,
    output logic o_result_valid,
    output id_t  o_result_id,
    output logic o_result_csr,
    output logic o_idle,

    // ARRAY AND RESULT STAGE
    output arr_ctl_t o_arr_ctl,
    output drain_t   o_drain,
    output drain_t   o_drain_next,
    output czero_t   o_czero,
    output crow_rd_t o_crow_rd,

    // LOAD-STORE PATH
    output mem_cmd_t   o_mem_cmd,
    input  logic       i_ctx_free,
    input  logic       i_sb_free,
    // The completion report and most of the fault record are for the core and the CSRs.
    /* verilator lint_off UNUSEDSIGNAL */
    input  mem_cpl_t   i_mem_cpl,
    input  logic       i_fault_seen,
    input  logic       i_mem_busy,
    input  fault_rec_t i_fault_rec,
    /* verilator lint_on UNUSEDSIGNAL */

    // CSR BLOCK
    output csr_cmd_t o_csr_cmd,
    output status_t  o_status
);

  localparam int LAST_STEP = STEPS - 1;
  localparam int LAST_ROW = ROWS - 1;
  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int VISIBLE_W = $clog2(SLOT_VISIBLE + 1);
  localparam int DRAIN_DELAY = SLOT_DRAIN - LAST_STEP;

  // A LOAD decided at this step issues in the cycle of the last operand read.
  localparam int WAR_STEP = STEPS - 2;

  typedef enum logic [1:0] {
    FREEZE_NONE,
    FREEZE_WAIT,  // fault seen, memory ops still outstanding
    FREEZE_TRAP,  // trap pulse on the core port
    FREEZE_HELD   // trap sent, waiting for a flush
  } freeze_e;

  // QUEUE
  uop_t               head;
  logic               head_valid;
  logic               queue_full;
  logic [COUNT_W-1:0] queue_count;
  logic [COUNT_W-1:0] queue_count_nxt;
  logic               push;
  logic               issue;

  assign o_uop_ready = i_rst_n && !queue_full;
  assign push = i_uop_valid && o_uop_ready && !i_flush;
  assign queue_count_nxt = i_flush ? '0 : queue_count + COUNT_W'(push) - COUNT_W'(issue);

  mxu_seq_queue #(
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (push),
      .i_push_uop  (i_uop),
      .i_pop       (issue),
      .i_flush     (i_flush),
      .o_head      (head),
      .o_head_valid(head_valid),
      .o_full      (queue_full),
      .o_count     (queue_count)
  );

  // REGISTERS
  logic issued_valid_r;
  id_t issued_id_r;
  arr_ctl_t arr_ctl_r;
  arr_ctl_t arr_ctl_nxt;
  c_tile_t arr_c_tile_r;  // C tile of the op on the tile-file ports
  c_tile_t arr_c_tile_nxt;
  crow_rd_t crow_rd_r;
  crow_rd_t crow_rd_nxt;
  mem_cmd_t mem_cmd_r;
  mem_cmd_t mem_cmd_nxt;
  czero_t czero_r;
  czero_t czero_nxt;
  csr_cmd_t csr_cmd_r;
  csr_cmd_t csr_cmd_nxt;
  drain_t drain_entry;
  drain_t drain_r[DRAIN_DELAY];
  logic result_valid_r;
  logic result_valid_nxt;
  id_t result_id_r;
  logic result_csr_r;
  logic [N_TILES-1:0] load_pending_r;
  logic [N_TILES-1:0] load_pending_nxt;
  logic store_pending_r;
  logic store_pending_nxt;
  tile_t store_tile_r;
  tile_t store_tile_nxt;
  logic [N_C_TILES-1:0][VISIBLE_W-1:0] visible_count_r;  // cycles until C is visible
  logic [N_C_TILES-1:0][VISIBLE_W-1:0] visible_count_nxt;
  freeze_e freeze_r;
  freeze_e freeze_nxt;
  logic trap_valid_r;
  logic trap_valid_nxt;
  id_t trap_id_r;
  id_t trap_id_nxt;
  logic idle_r;
  logic idle_nxt;
  status_t status_r;

  // HEAD DECODE
  logic head_mma;
  logic head_load;
  logic head_store;
  logic head_zero;
  logic head_readc;
  logic head_csr;
  logic head_tile_ok;
  logic head_tile_c;
  logic head_int;
  c_tile_t target_c;
  tile_t target_c_tile;

  assign head_tile_ok = head.tile < tile_t'(N_TILES);
  assign head_tile_c = head.tile >= TILE_C0;
  assign head_int = (head.fmt == FMT_INT8) || (head.fmt == FMT_INT4);

  always_comb begin
    head_mma   = 1'b0;
    head_load  = 1'b0;
    head_store = 1'b0;
    head_zero  = 1'b0;
    head_readc = 1'b0;
    head_csr   = 1'b0;
    unique case (head.op)
      OP_MMA:   head_mma = 1'b1;
      OP_LOAD:  head_load = head_tile_ok;
      OP_STORE: head_store = head_tile_ok;
      OP_ZERO:  head_zero = 1'b1;
      OP_READC: head_readc = 1'b1;
      OP_CSRR:  head_csr = 1'b1;
      OP_CSRW:  head_csr = 1'b1;
      default:  ;
    endcase
  end

  // C tile touched by the head, whether named by c_tile or by tile
  assign target_c = (head_load || head_store) ? head.tile[C_TILE_W-1:0] : head.c_tile;
  assign target_c_tile = TILE_C0 + tile_t'(target_c);

  // HAZARDS
  logic port_free;
  logic crow_free;
  logic chain;
  logic c_hidden;
  logic c_load_pending;
  logic c_store_pending;
  logic war_wait;
  logic any_load_pending;
  logic arrays_settled;
  logic memory_quiet;

  assign port_free = !arr_ctl_r.valid || (arr_ctl_r.step == step_t'(LAST_STEP));
  assign crow_free = !crow_rd_r.valid || !crow_rd_r.store ||
      (crow_rd_r.row == row_idx_t'(LAST_ROW));

  // An INT op on the ports' last step with the same C and format is continued.
  assign chain = head_mma && head_int && arr_ctl_r.valid && !arr_ctl_r.store &&
      (arr_ctl_r.step == step_t'(LAST_STEP)) && (arr_ctl_r.fmt == head.fmt) &&
      (arr_c_tile_r == head.c_tile);

  // A count of one or zero means the write is visible at the next cycle.
  assign c_hidden = visible_count_r[target_c] > VISIBLE_W'(1);
  assign c_load_pending = load_pending_r[target_c_tile];
  assign c_store_pending = store_pending_r && (store_tile_r == target_c_tile);

  // Only the op on the ports reads input tiles, and a STORE sets both tile fields.
  assign war_wait = arr_ctl_r.valid && (arr_ctl_r.step < step_t'(WAR_STEP)) &&
      ((arr_ctl_r.a_tile == head.tile[IN_TILE_W-1:0]) ||
       (arr_ctl_r.b_tile == head.tile[IN_TILE_W-1:0]));

  assign any_load_pending = |load_pending_r;
  assign memory_quiet = !i_mem_busy && !any_load_pending && !store_pending_r;

  always_comb begin
    arrays_settled = 1'b1;
    for (int c = 0; c < N_C_TILES; c++) begin
      if (visible_count_r[c] > VISIBLE_W'(1)) begin
        arrays_settled = 1'b0;
      end
    end
  end

  // ISSUE DECISION
  logic head_clear;
  logic select;

  always_comb begin
    head_clear = 1'b1;
    if (head_mma) begin
      head_clear = port_free && !load_pending_r[{1'b0, head.a_tile}] &&
          !load_pending_r[{1'b0, head.b_tile}] && !c_load_pending && !c_store_pending;
    end else if (head_load) begin
      head_clear = i_ctx_free && !store_pending_r && !load_pending_r[head.tile] &&
          (head_tile_c ? !c_hidden : !war_wait);
    end else if (head_store) begin
      head_clear = i_ctx_free && i_sb_free && !store_pending_r && !any_load_pending &&
          (head_tile_c ? (!c_hidden && crow_free) : port_free);
    end else if (head_zero) begin
      head_clear = !c_hidden && !c_load_pending && !c_store_pending;
    end else if (head_readc) begin
      head_clear = !c_hidden && !c_load_pending && crow_free;
    end else if (head_csr) begin
      head_clear = arrays_settled && memory_quiet;
    end
  end

  // The flush cancels the selection made in its own cycle. A fault report blocks
  // the decision it meets, so nothing issues later than the cycle after it.
  assign select = head_valid && (freeze_r == FREEZE_NONE) && !i_fault_seen && head_clear;
  assign issue  = select && !i_flush;

  // TILE-FILE PORTS
  always_comb begin
    arr_ctl_nxt    = arr_ctl_r;
    arr_c_tile_nxt = arr_c_tile_r;
    if (issue && head_mma) begin
      arr_ctl_nxt.valid       = 1'b1;
      arr_ctl_nxt.store       = 1'b0;
      arr_ctl_nxt.a_tile      = head.a_tile;
      arr_ctl_nxt.b_tile      = head.b_tile;
      arr_ctl_nxt.step        = '0;
      arr_ctl_nxt.fmt         = head.fmt;
      arr_ctl_nxt.a_signed    = head.a_signed;
      arr_ctl_nxt.b_signed    = head.b_signed;
      arr_ctl_nxt.chain_start = !chain;
      arr_c_tile_nxt          = head.c_tile;
    end else if (issue && head_store && !head_tile_c) begin
      arr_ctl_nxt.valid       = 1'b1;
      arr_ctl_nxt.store       = 1'b1;
      arr_ctl_nxt.a_tile      = head.tile[IN_TILE_W-1:0];
      arr_ctl_nxt.b_tile      = head.tile[IN_TILE_W-1:0];
      arr_ctl_nxt.step        = '0;
      arr_ctl_nxt.fmt         = FMT_INT8;
      arr_ctl_nxt.a_signed    = 1'b0;
      arr_ctl_nxt.b_signed    = 1'b0;
      arr_ctl_nxt.chain_start = 1'b1;
    end else if (arr_ctl_r.valid && (arr_ctl_r.step != step_t'(LAST_STEP))) begin
      arr_ctl_nxt.step = arr_ctl_r.step + 1'b1;
    end else begin
      arr_ctl_nxt.valid = 1'b0;
    end
  end

  // DRAIN SCHEDULE
  // The drain is booked at the last step, once the next decision shows whether
  // a chained op follows, and then delayed to t+18.
  assign drain_entry.valid = arr_ctl_r.valid && !arr_ctl_r.store &&
      (arr_ctl_r.step == step_t'(LAST_STEP)) && !(issue && chain);
  assign drain_entry.c_tile = arr_c_tile_r;
  assign drain_entry.fmt = arr_ctl_r.fmt;

  // C ROW READ PORT
  always_comb begin
    crow_rd_nxt = crow_rd_r;
    if (issue && head_readc) begin
      crow_rd_nxt.valid  = 1'b1;
      crow_rd_nxt.store  = 1'b0;
      crow_rd_nxt.c_tile = head.c_tile;
      crow_rd_nxt.row    = head.row;
    end else if (issue && head_store && head_tile_c) begin
      crow_rd_nxt.valid  = 1'b1;
      crow_rd_nxt.store  = 1'b1;
      crow_rd_nxt.c_tile = target_c;
      crow_rd_nxt.row    = '0;
    end else if (crow_rd_r.valid && crow_rd_r.store && (crow_rd_r.row != row_idx_t'(LAST_ROW))) begin
      crow_rd_nxt.row = crow_rd_r.row + 1'b1;
    end else begin
      crow_rd_nxt.valid = 1'b0;
    end
  end

  // ISSUE-CYCLE COMMANDS
  always_comb begin
    mem_cmd_nxt.valid     = issue && (head_load || head_store);
    mem_cmd_nxt.write     = head_store;
    mem_cmd_nxt.id        = head.id;
    mem_cmd_nxt.tile      = head.tile;
    mem_cmd_nxt.base      = head.base;
    mem_cmd_nxt.stride    = head.stride;
    mem_cmd_nxt.start_row = head.row;

    czero_nxt.valid       = issue && head_zero;
    czero_nxt.c_tile      = head.c_tile;

    csr_cmd_nxt.valid     = issue && head_csr;
    csr_cmd_nxt.write     = head.op == OP_CSRW;
    csr_cmd_nxt.id        = head.id;
    csr_cmd_nxt.addr      = head.csr_addr;
    csr_cmd_nxt.wdata     = head.csr_wdata;
  end

  // READC and CSRR report one cycle after issue.
  assign result_valid_nxt = (crow_rd_r.valid && !crow_rd_r.store) ||
      (csr_cmd_r.valid && !csr_cmd_r.write);

  // SCOREBOARD
  always_comb begin
    load_pending_nxt  = load_pending_r;
    store_pending_nxt = store_pending_r;
    store_tile_nxt    = store_tile_r;
    if (i_mem_cpl.valid && !i_mem_cpl.write) begin
      load_pending_nxt[i_mem_cpl.tile] = 1'b0;
    end
    if (i_mem_cpl.valid && i_mem_cpl.write) begin
      store_pending_nxt = 1'b0;
    end
    if (issue && head_load) begin
      load_pending_nxt[head.tile] = 1'b1;
    end
    if (issue && head_store) begin
      store_pending_nxt = 1'b1;
      store_tile_nxt    = head.tile;
    end

    for (int c = 0; c < N_C_TILES; c++) begin
      if (issue && head_mma && (head.c_tile == c_tile_t'(c))) begin
        visible_count_nxt[c] = VISIBLE_W'(SLOT_VISIBLE);
      end else if (visible_count_r[c] != '0) begin
        visible_count_nxt[c] = visible_count_r[c] - 1'b1;
      end else begin
        visible_count_nxt[c] = '0;
      end
    end
  end

  // FAULT FREEZE AND TRAP
  always_comb begin
    freeze_nxt     = freeze_r;
    trap_valid_nxt = 1'b0;
    trap_id_nxt    = trap_id_r;
    unique case (freeze_r)
      FREEZE_NONE: begin
        if (i_fault_seen) begin
          freeze_nxt = FREEZE_WAIT;
        end
      end
      FREEZE_WAIT: begin
        if (memory_quiet) begin
          freeze_nxt     = FREEZE_TRAP;
          trap_valid_nxt = 1'b1;
          trap_id_nxt    = i_fault_rec.id;
        end
      end
      FREEZE_TRAP: freeze_nxt = FREEZE_HELD;
      FREEZE_HELD: begin
        if (i_flush) begin
          freeze_nxt = FREEZE_NONE;
        end
      end
      default: freeze_nxt = FREEZE_NONE;
    endcase
  end

  // IDLE AND STATUS
  always_comb begin
    idle_nxt = (queue_count_nxt == '0) && !issue && !result_valid_nxt &&
        (load_pending_nxt == '0) && !store_pending_nxt &&
        ((freeze_nxt == FREEZE_NONE) || (freeze_nxt == FREEZE_HELD));
    for (int c = 0; c < N_C_TILES; c++) begin
      if (visible_count_nxt[c] != '0) begin
        idle_nxt = 1'b0;
      end
    end
  end

  // STATE UPDATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_valid_r  <= 1'b0;
      issued_id_r     <= '0;
      arr_ctl_r       <= '0;
      arr_c_tile_r    <= '0;
      crow_rd_r       <= '0;
      mem_cmd_r       <= '0;
      czero_r         <= '0;
      csr_cmd_r       <= '0;
      result_valid_r  <= 1'b0;
      result_id_r     <= '0;
      result_csr_r    <= 1'b0;
      load_pending_r  <= '0;
      store_pending_r <= 1'b0;
      store_tile_r    <= '0;
      visible_count_r <= '0;
      freeze_r        <= FREEZE_NONE;
      trap_valid_r    <= 1'b0;
      trap_id_r       <= '0;
      idle_r          <= 1'b1;
      status_r        <= '0;
    end else begin
      issued_valid_r       <= issue;
      issued_id_r          <= head.id;
      arr_ctl_r            <= arr_ctl_nxt;
      arr_c_tile_r         <= arr_c_tile_nxt;
      crow_rd_r            <= crow_rd_nxt;
      mem_cmd_r            <= mem_cmd_nxt;
      czero_r              <= czero_nxt;
      csr_cmd_r            <= csr_cmd_nxt;
      result_valid_r       <= result_valid_nxt;
      result_id_r          <= issued_id_r;
      result_csr_r         <= csr_cmd_r.valid;
      load_pending_r       <= load_pending_nxt;
      store_pending_r      <= store_pending_nxt;
      store_tile_r         <= store_tile_nxt;
      visible_count_r      <= visible_count_nxt;
      freeze_r             <= freeze_nxt;
      trap_valid_r         <= trap_valid_nxt;
      trap_id_r            <= trap_id_nxt;
      idle_r               <= idle_nxt;
      status_r.queue_count <= queue_count_nxt;
      status_r.busy        <= !idle_nxt;
      status_r.freeze      <= freeze_nxt != FREEZE_NONE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < DRAIN_DELAY; i++) begin
        drain_r[i] <= '0;
      end
    end else begin
      drain_r[0] <= drain_entry;
      for (int i = 1; i < DRAIN_DELAY; i++) begin
        drain_r[i] <= drain_r[i-1];
      end
    end
  end

  // OUTPUTS
  // Reports are low in every reset cycle, the first one included.
  assign o_issued_valid = issued_valid_r && i_rst_n;
  assign o_issued_id    = issued_id_r;
  assign o_trap_valid   = trap_valid_r && i_rst_n;
  assign o_trap_id      = trap_id_r;
  assign o_result_valid = result_valid_r && i_rst_n;
  assign o_result_id    = result_id_r;
  assign o_result_csr   = result_csr_r;
  assign o_idle         = idle_r;
  assign o_arr_ctl      = arr_ctl_r;
  assign o_drain        = drain_r[DRAIN_DELAY-1];
  assign o_drain_next   = drain_r[DRAIN_DELAY-2];
  assign o_czero        = czero_r;
  assign o_crow_rd      = crow_rd_r;
  assign o_mem_cmd      = mem_cmd_r;
  assign o_csr_cmd      = csr_cmd_r;
  assign o_status       = status_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_uop_ready);

  // Nothing offered or queued at a flush is reported afterwards.
  a_flush_cancels_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |=> !o_issued_valid);

  a_flush_empties_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |=> queue_count == '0);

  a_reports_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_issued_valid && !o_trap_valid && !o_result_valid);

  a_no_issue_after_fault :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fault_seen |=> !o_issued_valid);

  a_no_issue_when_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      freeze_r != FREEZE_NONE |=> !o_issued_valid);

  a_ports_run_sixteen_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arr_ctl_r.valid && (arr_ctl_r.step != step_t'(LAST_STEP))
      |=> arr_ctl_r.valid && (arr_ctl_r.step == $past(
      arr_ctl_r.step
  ) + 1'b1));

  a_array_op_reported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arr_ctl_r.valid && (arr_ctl_r.step == '0) |-> o_issued_valid);

  a_memory_op_reported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mem_cmd_r.valid |-> o_issued_valid);

  a_chain_follows_last_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arr_ctl_r.valid && !arr_ctl_r.store && (arr_ctl_r.step == '0) && !arr_ctl_r.chain_start
      |-> $past(
      arr_ctl_r.valid && !arr_ctl_r.store && (arr_ctl_r.step == step_t'(LAST_STEP))
  ) && ($past(
      arr_ctl_r.fmt
  ) == arr_ctl_r.fmt) && ($past(
      arr_c_tile_r
  ) == arr_c_tile_r) && ((arr_ctl_r.fmt == FMT_INT8) || (arr_ctl_r.fmt == FMT_INT4)));

  a_no_drain_under_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_drain.valid |-> !(arr_ctl_r.valid && !arr_ctl_r.store && !arr_ctl_r.chain_start &&
                          (arr_ctl_r.step == step_t'(DRAIN_DELAY - 1))));

  a_crow_read_visible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      crow_rd_r.valid |-> (visible_count_r[crow_rd_r.c_tile] == '0) &&
                          !load_pending_r[TILE_C0 + tile_t'(crow_rd_r.c_tile)]);

  a_czero_visible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      czero_r.valid |-> (visible_count_r[czero_r.c_tile] == '0) &&
                        !load_pending_r[TILE_C0 + tile_t'(czero_r.c_tile)]);

  a_csr_after_everything :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      csr_cmd_r.valid |-> (visible_count_r == '0) && (load_pending_r == '0) && !store_pending_r);

  a_store_alone_in_memory :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      store_pending_r |-> load_pending_r == '0);

  a_load_completion_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_cpl.valid && !i_mem_cpl.write
      |-> (i_mem_cpl.tile < tile_t'(N_TILES)) && load_pending_r[i_mem_cpl.tile]);

  a_store_completion_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_cpl.valid && i_mem_cpl.write |-> store_pending_r && (i_mem_cpl.tile == store_tile_r));

  a_trap_after_memory :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trap_valid |-> $past(
      !i_mem_busy && !any_load_pending && !store_pending_r
  ));

  a_trap_is_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trap_valid |=> !o_trap_valid);

  a_drain_next_leads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_drain == $past(
      o_drain_next
  ));
`endif

endmodule
