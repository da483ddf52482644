// Shadow model of the sequencer ports and the checks built on it, bound into every mxu_seq.
`ifndef SYNTHESIS
module mxu_seq_checker
  import mxu_pkg::*;
#(
    // The parameter shadows the package size so that reduced arrays build.
    /* verilator lint_off VARHIDDEN */
    parameter  int ROWS    = mxu_pkg::ROWS,
    /* verilator lint_on VARHIDDEN */
    localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    // Every port is an input named after the sequencer signal it watches, so the
    // checks below read as they would inside the sequencer.
    input logic i_clk,
    input logic i_rst_n,

    // CORE ISSUE PORT
    input logic i_uop_valid,
    input logic o_uop_ready,
    input uop_t i_uop,
    input logic i_flush,

    // CORE REPORTS
    input logic o_issued_valid,
    input id_t  o_issued_id,
    input logic o_result_valid,
    input id_t  o_result_id,
    input logic o_result_csr,

    // ARRAY AND RESULT STAGE
    input arr_ctl_t o_arr_ctl,
    input drain_t   o_drain,
    input czero_t   o_czero,
    input crow_rd_t o_crow_rd,

    // LOAD-STORE PATH
    input mem_cmd_t o_mem_cmd,
    // Only the kind and tile of a completion are followed.
    /* verilator lint_off UNUSEDSIGNAL */
    input mem_cpl_t i_mem_cpl,
    /* verilator lint_on UNUSEDSIGNAL */

    // CSR BLOCK
    input csr_cmd_t o_csr_cmd,
    // Only the queue count is checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input status_t  o_status,
    /* verilator lint_on UNUSEDSIGNAL */

    // SEQUENCER INTERNALS
    input uop_t               head,
    input logic               issue,
    input logic [COUNT_W-1:0] queue_count
);

  localparam int LAST_STEP = STEPS - 1;
  localparam int LAST_ROW = ROWS - 1;
  localparam int VISIBLE_W = $clog2(SLOT_VISIBLE + 1);

  // SHADOW MODEL
  // Rebuilt from the ports and the op taken from the head, for the checks below.
  localparam int ACCEPTED_W = $clog2(QUEUE_DEPTH + 2);
  localparam int LAND_W = 2;

  typedef struct packed {
    logic    valid;
    c_tile_t c_tile;
    fmt_e    fmt;
  } drain_due_t;

  uop_t                                issued_op_r;  // op behind o_issued_valid
  logic                                accept;
  logic [ACCEPTED_W-1:0]               accepted_r;  // accepted, not yet reported or flushed
  logic [ACCEPTED_W-1:0]               accepted_after;
  logic                                watch_valid_r;
  logic [ACCEPTED_W-1:0]               watch_ahead_r;
  uop_t                                watch_uop_r;
  arr_ctl_t                            expect_arr_r;
  arr_ctl_t                            expect_arr;
  c_tile_t                             expect_arr_c_r;
  c_tile_t                             expect_arr_c;
  crow_rd_t                            expect_crow_r;
  crow_rd_t                            expect_crow;
  drain_due_t [SLOT_DRAIN:1]           drain_due_r;
  logic                                result_due_r;
  id_t                                 result_due_id_r;
  logic                                result_due_csr_r;
  logic [N_TILES-1:0]                  loads_out_r;
  logic                                store_out_r;
  tile_t                               store_out_tile_r;
  logic [N_C_TILES-1:0][VISIBLE_W-1:0] write_slot_r;  // cycles to the last C write slot
  logic [N_C_TILES-1:0][LAND_W-1:0]    land_r;  // cycles until drained rows land

  // Reported op decode
  logic    op_int;
  logic    op_tile_ok;
  c_tile_t op_tile_c;
  logic    op_mma;
  logic    op_load;
  logic    op_store;
  logic    op_store_in;
  logic    op_store_c;
  logic    op_zero;
  logic    op_readc;
  logic    op_csr;
  logic    op_array;
  logic    op_crow;
  logic    op_result;
  logic    op_chained;

  assign op_int = (issued_op_r.fmt == FMT_INT8) || (issued_op_r.fmt == FMT_INT4);
  assign op_tile_ok = issued_op_r.tile < tile_t'(N_TILES);
  assign op_tile_c = c_tile_t'(issued_op_r.tile - TILE_C0);
  assign op_mma = o_issued_valid && (issued_op_r.op == OP_MMA);
  assign op_load = o_issued_valid && (issued_op_r.op == OP_LOAD) && op_tile_ok;
  assign op_store = o_issued_valid && (issued_op_r.op == OP_STORE) && op_tile_ok;
  assign op_store_in = op_store && (issued_op_r.tile < TILE_C0);
  assign op_store_c = op_store && (issued_op_r.tile >= TILE_C0);
  assign op_zero = o_issued_valid && (issued_op_r.op == OP_ZERO);
  assign op_readc = o_issued_valid && (issued_op_r.op == OP_READC);
  assign op_csr = o_issued_valid && ((issued_op_r.op == OP_CSRR) || (issued_op_r.op == OP_CSRW));
  assign op_array = op_mma || op_store_in;
  assign op_crow = op_readc || op_store_c;
  assign op_result = op_readc || (o_issued_valid && (issued_op_r.op == OP_CSRR));

  // An INT op one op length behind an INT op on the same C and format
  assign op_chained = op_mma && op_int && expect_arr_r.valid && !expect_arr_r.store &&
      (expect_arr_r.step == step_t'(LAST_STEP)) && (expect_arr_r.fmt == issued_op_r.fmt) &&
      (expect_arr_c_r == issued_op_r.c_tile);

  assign accept = i_uop_valid && o_uop_ready && !i_flush;
  assign accepted_after = accepted_r - ACCEPTED_W'(o_issued_valid);

  // Expected tile-file port
  always_comb begin
    expect_arr   = '0;
    expect_arr_c = expect_arr_c_r;
    if (op_array) begin
      expect_arr.valid       = 1'b1;
      expect_arr.store       = op_store_in;
      expect_arr.a_tile      = op_store_in ? in_tile_t'(issued_op_r.tile) : issued_op_r.a_tile;
      expect_arr.b_tile      = op_store_in ? in_tile_t'(issued_op_r.tile) : issued_op_r.b_tile;
      expect_arr.fmt         = issued_op_r.fmt;
      expect_arr.a_signed    = issued_op_r.a_signed;
      expect_arr.b_signed    = issued_op_r.b_signed;
      expect_arr.chain_start = !op_chained;
      expect_arr_c           = issued_op_r.c_tile;
    end else if (expect_arr_r.valid && (expect_arr_r.step != step_t'(LAST_STEP))) begin
      expect_arr      = expect_arr_r;
      expect_arr.step = expect_arr_r.step + 1'b1;
    end
  end

  // Expected C row port
  always_comb begin
    expect_crow = '0;
    if (op_readc) begin
      expect_crow.valid  = 1'b1;
      expect_crow.c_tile = issued_op_r.c_tile;
      expect_crow.row    = issued_op_r.row;
    end else if (op_store_c) begin
      expect_crow.valid  = 1'b1;
      expect_crow.store  = 1'b1;
      expect_crow.c_tile = op_tile_c;
    end else if (expect_crow_r.valid && expect_crow_r.store &&
                 (expect_crow_r.row != row_idx_t'(LAST_ROW))) begin
      expect_crow     = expect_crow_r;
      expect_crow.row = expect_crow_r.row + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_op_r      <= '0;
      accepted_r       <= '0;
      watch_valid_r    <= 1'b0;
      watch_ahead_r    <= '0;
      watch_uop_r      <= '0;
      expect_arr_r     <= '0;
      expect_arr_c_r   <= '0;
      expect_crow_r    <= '0;
      drain_due_r      <= '0;
      result_due_r     <= 1'b0;
      result_due_id_r  <= '0;
      result_due_csr_r <= 1'b0;
      loads_out_r      <= '0;
      store_out_r      <= 1'b0;
      store_out_tile_r <= '0;
      write_slot_r     <= '0;
      land_r           <= '0;
    end else begin
      if (issue) begin
        issued_op_r <= head;
      end

      accepted_r <= i_flush ? '0 : accepted_after + ACCEPTED_W'(accept);

      // The first op accepted while none is watched is followed to its report.
      if (!watch_valid_r) begin
        watch_valid_r <= accept;
        watch_ahead_r <= accepted_after;
        watch_uop_r   <= i_uop;
      end else if (o_issued_valid && (watch_ahead_r == '0)) begin
        watch_valid_r <= 1'b0;
      end else if (i_flush) begin
        watch_valid_r <= 1'b0;
      end else if (o_issued_valid) begin
        watch_ahead_r <= watch_ahead_r - 1'b1;
      end

      expect_arr_r   <= expect_arr;
      expect_arr_c_r <= expect_arr_c;
      expect_crow_r  <= expect_crow;

      // A chained op cancels the drain of the op ahead of it.
      drain_due_r[1] <= '{valid: op_mma, c_tile: issued_op_r.c_tile, fmt: issued_op_r.fmt};
      for (int age = 2; age <= SLOT_DRAIN; age++) begin
        drain_due_r[age] <= drain_due_r[age-1];
      end
      if (op_chained) begin
        drain_due_r[STEPS+1].valid <= 1'b0;
      end

      result_due_r     <= op_result;
      result_due_id_r  <= o_issued_id;
      result_due_csr_r <= issued_op_r.op == OP_CSRR;

      // Memory ops in flight
      if (i_mem_cpl.valid && !i_mem_cpl.write) begin
        loads_out_r[i_mem_cpl.tile] <= 1'b0;
      end
      if (i_mem_cpl.valid && i_mem_cpl.write) begin
        store_out_r <= 1'b0;
      end
      if (o_mem_cmd.valid && !o_mem_cmd.write && (o_mem_cmd.tile < tile_t'(N_TILES))) begin
        loads_out_r[o_mem_cmd.tile] <= 1'b1;
      end
      if (o_mem_cmd.valid && o_mem_cmd.write) begin
        store_out_r      <= 1'b1;
        store_out_tile_r <= o_mem_cmd.tile;
      end

      // C write slots
      for (int c = 0; c < N_C_TILES; c++) begin
        if (op_mma && (issued_op_r.c_tile == c_tile_t'(c))) begin
          write_slot_r[c] <= VISIBLE_W'(SLOT_VISIBLE - 1);
        end else if (write_slot_r[c] != '0) begin
          write_slot_r[c] <= write_slot_r[c] - 1'b1;
        end
        if (o_drain.valid && (o_drain.c_tile == c_tile_t'(c))) begin
          land_r[c] <= LAND_W'(SLOT_VISIBLE - SLOT_DRAIN - 1);
        end else if (land_r[c] != '0) begin
          land_r[c] <= land_r[c] - 1'b1;
        end
      end
    end
  end

  // Port tiles
  tile_t   arr_a_tile;
  tile_t   arr_b_tile;
  tile_t   crow_tile;
  tile_t   drain_tile;
  tile_t   zero_tile;
  c_tile_t load_c;

  assign arr_a_tile = tile_t'(o_arr_ctl.a_tile);
  assign arr_b_tile = tile_t'(o_arr_ctl.b_tile);
  assign crow_tile = TILE_C0 + tile_t'(o_crow_rd.c_tile);
  assign drain_tile = TILE_C0 + tile_t'(o_drain.c_tile);
  assign zero_tile = TILE_C0 + tile_t'(o_czero.c_tile);
  assign load_c = c_tile_t'(o_mem_cmd.tile - TILE_C0);

  // QUEUE ORDER AND COUNT
  a_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_issued_valid |-> (accepted_r != '0) && (o_issued_id == issued_op_r.id));

  a_watched_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watch_valid_r && o_issued_valid && (watch_ahead_r == '0) |-> issued_op_r == watch_uop_r);

  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (accepted_after <= ACCEPTED_W'(QUEUE_DEPTH)) &&
      (ACCEPTED_W'(o_status.queue_count) == accepted_after) &&
      (ACCEPTED_W'(queue_count) == accepted_after));

  a_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_uop_ready == (accepted_after < ACCEPTED_W'(QUEUE_DEPTH)));

  // MEMORY AND WRITE ORDER
  a_arr_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_arr_ctl.valid |-> !loads_out_r[arr_a_tile] && !loads_out_r[arr_b_tile]);

  a_crow_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_crow_rd.valid |-> !loads_out_r[crow_tile] && (write_slot_r[o_crow_rd.c_tile] == '0) &&
                          (land_r[o_crow_rd.c_tile] == '0));

  a_drain_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_drain.valid |-> !loads_out_r[drain_tile] && (land_r[o_drain.c_tile] == '0) &&
                        !(store_out_r && (store_out_tile_r == drain_tile)));

  a_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_czero.valid |-> !loads_out_r[zero_tile] && (write_slot_r[o_czero.c_tile] == '0) &&
                        (land_r[o_czero.c_tile] == '0) &&
                        !(store_out_r && (store_out_tile_r == zero_tile)));

  a_load_cmd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_cmd.valid && !o_mem_cmd.write
      |-> !loads_out_r[o_mem_cmd.tile] && !store_out_r &&
          ((o_mem_cmd.tile < TILE_C0) || ((write_slot_r[load_c] == '0) && (land_r[load_c] == '0))));

  a_store_cmd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_cmd.valid && o_mem_cmd.write |-> !store_out_r && (loads_out_r == '0));

  // FIXED SLOTS
  a_arr_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      op_array |-> !(expect_arr_r.valid && (expect_arr_r.step != step_t'(LAST_STEP))));

  // The format and signs of an input-tile STORE are don't-care on the array.
  a_arr_ctl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_arr_ctl.valid == expect_arr.valid) &&
      (!expect_arr.valid ||
       ((o_arr_ctl.store == expect_arr.store) && (o_arr_ctl.step == expect_arr.step) &&
        (o_arr_ctl.a_tile == expect_arr.a_tile) && (o_arr_ctl.b_tile == expect_arr.b_tile) &&
        (expect_arr.store ||
         ((o_arr_ctl.fmt == expect_arr.fmt) && (o_arr_ctl.a_signed == expect_arr.a_signed) &&
          (o_arr_ctl.b_signed == expect_arr.b_signed) &&
          (o_arr_ctl.chain_start == expect_arr.chain_start))))));

  a_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_drain.valid == drain_due_r[SLOT_DRAIN].valid) &&
      (!o_drain.valid || ((o_drain.c_tile == drain_due_r[SLOT_DRAIN].c_tile) &&
                          (o_drain.fmt == drain_due_r[SLOT_DRAIN].fmt))));

  a_crow_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      op_crow |-> !(expect_crow_r.valid && expect_crow_r.store &&
                    (expect_crow_r.row != row_idx_t'(LAST_ROW))));

  a_crow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_crow_rd.valid == expect_crow.valid) &&
      (!expect_crow.valid ||
       ((o_crow_rd.store == expect_crow.store) && (o_crow_rd.c_tile == expect_crow.c_tile) &&
        (o_crow_rd.row == expect_crow.row))));

  a_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_result_valid == result_due_r) &&
      (!result_due_r || ((o_result_id == result_due_id_r) && (o_result_csr == result_due_csr_r))));

  a_mem_cmd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_mem_cmd.valid == (op_load || op_store)) &&
      (!o_mem_cmd.valid ||
       ((o_mem_cmd.write == op_store) && (o_mem_cmd.id == o_issued_id) &&
        (o_mem_cmd.tile == issued_op_r.tile) && (o_mem_cmd.start_row == issued_op_r.row) &&
        (o_mem_cmd.base == issued_op_r.base) && (o_mem_cmd.stride == issued_op_r.stride))));

  a_zero_cmd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_czero.valid == op_zero) && (!o_czero.valid || (o_czero.c_tile == issued_op_r.c_tile)));

  a_csr_cmd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_csr_cmd.valid == op_csr) &&
      (!o_csr_cmd.valid ||
       ((o_csr_cmd.write == (issued_op_r.op == OP_CSRW)) && (o_csr_cmd.id == o_issued_id) &&
        (o_csr_cmd.addr == issued_op_r.csr_addr) &&
        (!o_csr_cmd.write || (o_csr_cmd.wdata == issued_op_r.csr_wdata)))));

endmodule

// BIND
bind mxu_seq mxu_seq_checker #(
    .ROWS(ROWS)
) u_checker (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_uop_valid   (i_uop_valid),
    .o_uop_ready   (o_uop_ready),
    .i_uop         (i_uop),
    .i_flush       (i_flush),
    .o_issued_valid(o_issued_valid),
    .o_issued_id   (o_issued_id),
    .o_result_valid(o_result_valid),
    .o_result_id   (o_result_id),
    .o_result_csr  (o_result_csr),
    .o_arr_ctl     (o_arr_ctl),
    .o_drain       (o_drain),
    .o_czero       (o_czero),
    .o_crow_rd     (o_crow_rd),
    .o_mem_cmd     (o_mem_cmd),
    .i_mem_cpl     (i_mem_cpl),
    .o_csr_cmd     (o_csr_cmd),
    .o_status      (o_status),
    .head          (head),
    .issue         (issue),
    .queue_count   (queue_count)
);
`endif
