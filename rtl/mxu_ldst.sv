// Load-store path: memory-op contexts, row requests, tags, fault capture and store drain.
module mxu_ldst
  import mxu_pkg::*;
// The size parameters shadow the package defaults on purpose, so that reduced
// builds can override them.
/* verilator lint_off VARHIDDEN */
#(
    parameter  int ROWS       = mxu_pkg::ROWS,
    parameter  int LANES      = mxu_pkg::LANES,
    localparam int SLICE_BITS = LANES * 8
) (
    /* verilator lint_on VARHIDDEN */
    input logic i_clk,
    input logic i_rst_n,

    // SEQUENCER
    input  mem_cmd_t i_mem_cmd,
    input  logic     i_trap,
    output logic     o_ctx_free,
    output logic     o_sb_free,

    // STORE SOURCES
    // Only valid, store and step of the array control matter here.
    /* verilator lint_off UNUSEDSIGNAL */
    input arr_ctl_t                                 i_store_ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [ROWS-1:0][SLICE_BITS-1:0] i_store_col,
    input crow_rd_data_t                            i_crow_rd_data,

    // LOAD ROWS
    output trf_wr_t  o_trf_wr,
    output crow_wr_t o_crow_wr,

    // LSU PORT
    output logic     o_mem_req_valid,
    input  logic     i_mem_req_ready,
    output mem_req_t o_mem_req,
    input  logic     i_mem_rsp_valid,
    input  mem_rsp_t i_mem_rsp,
    input  logic     i_mem_idle,

    // REPORTS
    output mem_cpl_t   o_mem_cpl,
    output logic       o_fault_seen,
    output logic       o_mem_busy,
    output fault_rec_t o_fault_rec
);

  localparam int CTX_W = $clog2(N_CTX);
  localparam int COUNT_W = $clog2(ROWS + 1);
  localparam row_idx_t LAST_ROW = row_idx_t'(ROWS - 1);

  typedef logic [CTX_W-1:0] ctx_idx_t;
  typedef logic [COUNT_W-1:0] count_t;

  // CONTEXT TABLE
  logic [N_CTX-1:0] ctx_valid_r;
  logic [N_CTX-1:0] ctx_valid_nxt;
  logic [N_CTX-1:0] ctx_addr_ok_r;
  logic [N_CTX-1:0] ctx_addr_ok_nxt;
  logic [N_CTX-1:0] ctx_fault_r;
  logic [N_CTX-1:0] ctx_fault_nxt;
  logic [N_CTX-1:0] ctx_write_r;
  row_idx_t ctx_row_r[N_CTX];  // next row to request
  row_idx_t ctx_row_nxt[N_CTX];
  count_t ctx_pending_r[N_CTX];  // responses still due
  count_t ctx_pending_nxt[N_CTX];
  row_idx_t ctx_fault_row_r[N_CTX];
  row_idx_t ctx_fault_row_nxt[N_CTX];
  cause_t ctx_fault_cause_r[N_CTX];
  cause_t ctx_fault_cause_nxt[N_CTX];
  id_t ctx_id_r[N_CTX];
  tile_t ctx_tile_r[N_CTX];
  addr_t ctx_addr_r[N_CTX];  // address of the next row
  addr_t ctx_stride_r[N_CTX];
  logic [N_CTX-1:0][N_CTX-1:0] ctx_older_r;  // [i][j] set when i issued before j
  logic [N_CTX-1:0][N_CTX-1:0] ctx_older_nxt;

  // COMMAND
  logic cmd_take;
  ctx_idx_t alloc_ctx;
  logic [CTX_W:0] free_count;

  // ADDRESS GENERATION
  logic agen_valid;
  ctx_idx_t agen_ctx;
  addr_t agen_addr;

  // REQUEST ORDER
  ctx_idx_t order_r[N_CTX];
  logic [CTX_W:0] order_head_r;
  logic [CTX_W:0] order_tail_r;
  logic head_valid;
  ctx_idx_t head_ctx;
  logic head_write;
  row_idx_t head_row;
  addr_t head_addr;
  addr_t head_next_addr;
  logic head_last;

  // REQUEST ISSUE
  logic idle_seen_r;
  logic issue;
  logic req_open;
  logic req_valid_r;
  mem_req_t req_r;
  logic tag_avail;
  tag_t alloc_tag;
  logic sb_busy_r;
  logic sb_ready;
  row_data_t sb_data;

  // RESPONSE
  logic rsp_valid_r;
  mem_rsp_t rsp_r;
  logic rsp_take;
  logic rsp_owner_busy;
  ctx_idx_t rsp_ctx;
  row_idx_t rsp_row;
  logic rsp_last;
  logic rsp_lower;  // the response is the op's lowest fault so far
  logic rsp_load_row;
  logic rsp_fault;
  logic merged_fault;
  row_idx_t merged_row;
  cause_t merged_cause;

  // ROW WRITE
  logic wr_valid_r;
  tile_t wr_tile_r;
  row_idx_t wr_row_r;
  row_data_t wr_data_r;

  // COMPLETION
  mem_cpl_t cpl_r;

  // FAULT RECORD
  fault_rec_t rec_r;
  fault_rec_t rec_nxt;
  ctx_idx_t rec_ctx_r;
  ctx_idx_t rec_ctx_nxt;
  logic rec_live_r;  // the recorded op still holds rec_ctx_r
  logic rec_live_nxt;
  logic [N_CTX-1:0] rec_older_r;  // live contexts issued before the recorded op
  logic [N_CTX-1:0] rec_older_nxt;

  // COMMAND AND CONTEXT FREE
  // A command with a reserved tile takes no context and reports nothing.
  assign cmd_take = i_mem_cmd.valid && (i_mem_cmd.tile < tile_t'(N_TILES));

  always_comb begin
    alloc_ctx  = '0;
    free_count = '0;
    for (int c = N_CTX - 1; c >= 0; c--) begin
      if (!ctx_valid_r[c]) begin
        alloc_ctx  = ctx_idx_t'(c);
        free_count = free_count + 1'b1;
      end
    end
  end

  assign o_ctx_free = cmd_take ? free_count > 1 : free_count > 0;
  assign o_sb_free  = !sb_busy_r && !(cmd_take && i_mem_cmd.write);
  assign o_mem_busy = |ctx_valid_r || cmd_take;

  // START ADDRESS
  mxu_ldst_agen #(
      .CTX_W(CTX_W)
  ) u_agen (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (cmd_take),
      .i_ctx      (alloc_ctx),
      .i_base     (i_mem_cmd.base),
      .i_stride   (i_mem_cmd.stride),
      .i_start_row(i_mem_cmd.start_row),
      .o_valid    (agen_valid),
      .o_ctx      (agen_ctx),
      .o_addr     (agen_addr)
  );

  // LSU IDLE GATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_seen_r <= 1'b0;
    end else if (i_mem_idle) begin
      idle_seen_r <= 1'b1;
    end
  end

  // REQUEST ORDER
  // Contexts send their rows strictly in issue order, one op after the other.
  assign head_valid = order_head_r != order_tail_r;
  assign head_ctx = order_r[order_head_r[CTX_W-1:0]];
  assign head_write = ctx_write_r[head_ctx];
  assign head_row = ctx_row_r[head_ctx];
  assign head_addr = ctx_addr_r[head_ctx];
  assign head_last = head_row == LAST_ROW;
  assign head_next_addr = head_addr + ctx_stride_r[head_ctx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_head_r <= '0;
      order_tail_r <= '0;
    end else begin
      if (cmd_take) begin
        order_tail_r <= order_tail_r + 1'b1;
      end
      if (issue && head_last) begin
        order_head_r <= order_head_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd_take) begin
      order_r[order_tail_r[CTX_W-1:0]] <= alloc_ctx;
    end
  end

  // REQUEST ISSUE
  assign req_open = !req_valid_r || i_mem_req_ready;
  assign issue = idle_seen_r && head_valid && ctx_addr_ok_r[head_ctx] && tag_avail &&
      (!head_write || sb_ready) && req_open;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else if (req_open) begin
      req_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      req_r.write <= head_write;
      req_r.tag   <= alloc_tag;
      req_r.addr  <= head_addr;
      req_r.data  <= head_write ? sb_data : '0;
    end
  end

  // Valid is gated by the reset input as well, because the register clears only at
  // the end of the first reset cycle.
  assign o_mem_req_valid = req_valid_r && i_rst_n;
  assign o_mem_req       = req_r;

  // TAGS
  mxu_ldst_tags #(
      .CTX_W(CTX_W)
  ) u_tags (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_avail      (tag_avail),
      .o_alloc_tag  (alloc_tag),
      .i_alloc      (issue),
      .i_alloc_ctx  (head_ctx),
      .i_alloc_row  (head_row),
      .i_release    (rsp_take),
      .i_release_tag(rsp_r.tag),
      .o_owner_busy (rsp_owner_busy),
      .o_owner_ctx  (rsp_ctx),
      .o_owner_row  (rsp_row)
  );

  // STORE BUFFER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sb_busy_r <= 1'b0;
    end else if (cmd_take && i_mem_cmd.write) begin
      sb_busy_r <= 1'b1;
    end else if (issue && head_write && head_last) begin
      sb_busy_r <= 1'b0;
    end
  end

  mxu_ldst_sbuf #(
      .ROWS (ROWS),
      .LANES(LANES)
  ) u_sbuf (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (cmd_take && i_mem_cmd.write),
      .i_col_valid(i_store_ctl.valid && i_store_ctl.store),
      .i_col_step (i_store_ctl.step),
      .i_col      (i_store_col),
      .i_row_valid(i_crow_rd_data.valid && i_crow_rd_data.store),
      .i_row      (i_crow_rd_data.row),
      .i_row_data (i_crow_rd_data.data),
      .i_rd_en    (head_valid && head_write),
      .i_rd_row   (head_row),
      .o_rd_ready (sb_ready),
      .o_rd_data  (sb_data)
  );

  // RESPONSE REGISTER
  // Until the LSU has been idle once after reset, a response can only answer a request
  // sent before the reset, so it is dropped.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= i_mem_rsp_valid && idle_seen_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_mem_rsp_valid) begin
      rsp_r <= i_mem_rsp;
    end
  end

  // RESPONSE LOOKUP
  assign rsp_take = rsp_valid_r && rsp_owner_busy;
  assign rsp_fault = rsp_take && rsp_r.fault;
  assign rsp_last = ctx_pending_r[rsp_ctx] == count_t'(1);
  assign rsp_load_row = rsp_take && !ctx_write_r[rsp_ctx] && !rsp_r.fault;
  assign rsp_lower = rsp_r.fault && (!ctx_fault_r[rsp_ctx] || rsp_row < ctx_fault_row_r[rsp_ctx]);

  assign merged_fault = ctx_fault_r[rsp_ctx] || rsp_r.fault;
  assign merged_row = rsp_lower ? rsp_row : ctx_fault_row_r[rsp_ctx];
  assign merged_cause = rsp_lower ? rsp_r.cause : ctx_fault_cause_r[rsp_ctx];

  // CONTEXT CONTROL
  always_comb begin
    ctx_valid_nxt       = ctx_valid_r;
    ctx_addr_ok_nxt     = ctx_addr_ok_r;
    ctx_fault_nxt       = ctx_fault_r;
    ctx_row_nxt         = ctx_row_r;
    ctx_pending_nxt     = ctx_pending_r;
    ctx_fault_row_nxt   = ctx_fault_row_r;
    ctx_fault_cause_nxt = ctx_fault_cause_r;
    ctx_older_nxt       = ctx_older_r;

    // start address
    if (agen_valid) begin
      ctx_addr_ok_nxt[agen_ctx] = 1'b1;
    end

    // request
    if (issue) begin
      ctx_row_nxt[head_ctx] = head_row + 1'b1;
    end

    // response
    if (rsp_take) begin
      ctx_pending_nxt[rsp_ctx]     = ctx_pending_r[rsp_ctx] - 1'b1;
      ctx_fault_nxt[rsp_ctx]       = merged_fault;
      ctx_fault_row_nxt[rsp_ctx]   = merged_row;
      ctx_fault_cause_nxt[rsp_ctx] = merged_cause;
      if (rsp_last) begin
        ctx_valid_nxt[rsp_ctx] = 1'b0;
      end
    end

    // allocation
    if (cmd_take) begin
      ctx_valid_nxt[alloc_ctx]       = 1'b1;
      ctx_addr_ok_nxt[alloc_ctx]     = 1'b0;
      ctx_fault_nxt[alloc_ctx]       = 1'b0;
      ctx_row_nxt[alloc_ctx]         = i_mem_cmd.start_row;
      ctx_pending_nxt[alloc_ctx]     = count_t'(ROWS) - count_t'(i_mem_cmd.start_row);
      ctx_fault_row_nxt[alloc_ctx]   = '0;
      ctx_fault_cause_nxt[alloc_ctx] = '0;
      for (int c = 0; c < N_CTX; c++) begin
        ctx_older_nxt[alloc_ctx][c] = 1'b0;
        ctx_older_nxt[c][alloc_ctx] = ctx_valid_r[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_valid_r   <= '0;
      ctx_addr_ok_r <= '0;
      ctx_fault_r   <= '0;
      ctx_older_r   <= '0;
      for (int c = 0; c < N_CTX; c++) begin
        ctx_row_r[c]         <= '0;
        ctx_pending_r[c]     <= '0;
        ctx_fault_row_r[c]   <= '0;
        ctx_fault_cause_r[c] <= '0;
      end
    end else begin
      ctx_valid_r       <= ctx_valid_nxt;
      ctx_addr_ok_r     <= ctx_addr_ok_nxt;
      ctx_fault_r       <= ctx_fault_nxt;
      ctx_older_r       <= ctx_older_nxt;
      ctx_row_r         <= ctx_row_nxt;
      ctx_pending_r     <= ctx_pending_nxt;
      ctx_fault_row_r   <= ctx_fault_row_nxt;
      ctx_fault_cause_r <= ctx_fault_cause_nxt;
    end
  end

  // CONTEXT PAYLOAD
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < N_CTX; c++) begin
      if (cmd_take && alloc_ctx == ctx_idx_t'(c)) begin
        ctx_write_r[c]  <= i_mem_cmd.write;
        ctx_id_r[c]     <= i_mem_cmd.id;
        ctx_tile_r[c]   <= i_mem_cmd.tile;
        ctx_stride_r[c] <= i_mem_cmd.stride;
      end
    end
  end

  // One adder steps the address of the sending context, and the start address
  // arrives through the same write port.
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < N_CTX; c++) begin
      if (agen_valid && agen_ctx == ctx_idx_t'(c)) begin
        ctx_addr_r[c] <= agen_addr;
      end else if (issue && head_ctx == ctx_idx_t'(c)) begin
        ctx_addr_r[c] <= head_next_addr;
      end
    end
  end

  // LOAD ROW WRITE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= rsp_load_row;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rsp_load_row) begin
      wr_tile_r <= ctx_tile_r[rsp_ctx];
      wr_row_r  <= rsp_row;
      wr_data_r <= rsp_r.data;
    end
  end

  always_comb begin
    o_trf_wr.valid  = wr_valid_r && i_rst_n && (wr_tile_r < TILE_C0);
    o_trf_wr.tile   = in_tile_t'(wr_tile_r);
    o_trf_wr.row    = wr_row_r;
    o_trf_wr.data   = wr_data_r;
    o_crow_wr.valid = wr_valid_r && i_rst_n && (wr_tile_r >= TILE_C0);
    o_crow_wr.c_tile = c_tile_t'(wr_tile_r - TILE_C0);
    o_crow_wr.row   = wr_row_r;
    o_crow_wr.data  = wr_data_r;
  end

  // COMPLETION
  // Responses arrive one a cycle, so at most one op can finish in a cycle, and
  // its report goes out with its last row write.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cpl_r.valid <= 1'b0;
    end else begin
      cpl_r.valid <= rsp_take && rsp_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rsp_take && rsp_last) begin
      cpl_r.write        <= ctx_write_r[rsp_ctx];
      cpl_r.tile         <= ctx_tile_r[rsp_ctx];
      cpl_r.report.id    <= ctx_id_r[rsp_ctx];
      cpl_r.report.fault <= merged_fault;
      cpl_r.report.row   <= merged_row;
      cpl_r.report.cause <= merged_cause;
    end
  end

  // Valid is gated by the reset input, so that no report goes out in the power-on
  // reset cycle while the register still holds its initial value.
  always_comb begin
    o_mem_cpl       = cpl_r;
    o_mem_cpl.valid = cpl_r.valid && i_rst_n;
  end

  assign o_fault_seen = rsp_fault && i_rst_n;

  // FAULT RECORD
  // Ages are kept as an order matrix over the live contexts, so no sequence
  // number can wrap while a faulted op waits for its trap.
  always_comb begin
    rec_nxt       = rec_r;
    rec_ctx_nxt   = rec_ctx_r;
    rec_live_nxt  = rec_live_r;
    rec_older_nxt = rec_older_r;

    if (i_trap) begin
      rec_nxt.valid = 1'b0;
    end

    if (rsp_fault) begin
      if (!rec_nxt.valid || (!(rec_live_r && rec_ctx_r == rsp_ctx) && rec_older_r[rsp_ctx])) begin
        rec_nxt.valid = 1'b1;
        rec_nxt.id    = ctx_id_r[rsp_ctx];
        rec_nxt.write = ctx_write_r[rsp_ctx];
        rec_nxt.tile  = ctx_tile_r[rsp_ctx];
        rec_nxt.row   = rsp_row;
        rec_nxt.cause = rsp_r.cause;
        rec_ctx_nxt   = rsp_ctx;
        rec_live_nxt  = 1'b1;
        for (int c = 0; c < N_CTX; c++) begin
          rec_older_nxt[c] = ctx_valid_r[c] && ctx_older_r[c][rsp_ctx];
        end
      end else if (rec_live_r && rec_ctx_r == rsp_ctx && rsp_row < rec_r.row) begin
        rec_nxt.row   = rsp_row;
        rec_nxt.cause = rsp_r.cause;
      end
    end

    if (rsp_take && rsp_last && rec_ctx_nxt == rsp_ctx) begin
      rec_live_nxt = 1'b0;
    end

    if (cmd_take) begin
      rec_older_nxt[alloc_ctx] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_r       <= '0;
      rec_ctx_r   <= '0;
      rec_live_r  <= 1'b0;
      rec_older_r <= '0;
    end else begin
      rec_r       <= rec_nxt;
      rec_ctx_r   <= rec_ctx_nxt;
      rec_live_r  <= rec_live_nxt;
      rec_older_r <= rec_older_nxt;
    end
  end

  assign o_fault_rec = rec_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_req_valid && !i_mem_req_ready |=> o_mem_req_valid && $stable(
      o_mem_req
  ));

  a_no_req_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_mem_req_valid);

  a_no_report_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_mem_cpl.valid && !o_fault_seen && !o_trf_wr.valid && !o_crow_wr.valid);

  a_no_req_before_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !idle_seen_r |-> !o_mem_req_valid);

  a_cmd_has_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_take |-> !(&ctx_valid_r));

  a_store_has_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_take && i_mem_cmd.write |-> !sb_busy_r);

  a_start_row_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_take |-> int'(i_mem_cmd.start_row) < ROWS);

  a_head_is_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid |-> ctx_valid_r[head_ctx]);

  a_rsp_has_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_valid_r |-> rsp_owner_busy && ctx_valid_r[rsp_ctx]);

  a_rsp_was_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_take |-> ctx_pending_r[rsp_ctx] != '0);

  a_one_row_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_trf_wr.valid && o_crow_wr.valid));

  a_rec_is_faulted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rec_live_r |-> rec_r.valid && ctx_valid_r[rec_ctx_r] && ctx_fault_r[rec_ctx_r]);

  a_trap_when_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_trap |-> !rsp_fault);

  a_agen_ctx_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      agen_valid |-> ctx_valid_r[agen_ctx] && !ctx_addr_ok_r[agen_ctx]);
`endif

endmodule
