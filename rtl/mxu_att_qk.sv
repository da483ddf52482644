// Q banks, the 8x16 score cells, and score rounding and scaling four a cycle.
module mxu_att_qk
  import mxu_att_pkg::*;
  import mxu_att_qk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_scan_en,
    input logic i_gate_en,
    input logic i_flush,

    input att_ctx_t [N_BANKS-1:0] i_ctx,

    // Q ROWS
    input  att_rd_rsp_t                i_q_rsp,
    input  att_q_close_t               i_q_close,
    output logic         [N_BANKS-1:0] o_q_free,

    // K BLOCKS
    input  att_head_t     i_k_head,
    output logic          o_k_release,
    output att_slice_rd_t o_k_rd,
    input  att_slice_t    i_k_rd_data,

    // SCORES
    output att_score_t o_score,
    input  logic       i_score_ready
);

  localparam int Q_HALVES = D_MAX / mxu_pkg::ROW_BYTES;
  localparam int SLICE_BITS = SLICE_BYTES * 8;
  localparam int STEP_W = $clog2(D_MAX / PAIR);  // cycle of a block
  localparam int SLICE_IDX_W = SLICE_W + 1;  // {half, slice}
  localparam int GROUPS = BLOCK_TOKENS / SCORES_PER_BEAT;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int BEATS = G_MAX * GROUPS;
  localparam int BEAT_W = $clog2(BEATS);
  localparam int LANE_LATENCY = 6;  // drain read to o_score
  localparam int FIRST_STEP_DELAY = 4;  // first K read to first accumulate step

  // A block may start while the drain still reads the block before the last one, as
  // long as that read ends by the new block's first accumulate step.
  localparam logic [BEAT_W-1:0] START_BEAT = BEAT_W'(BEATS - 1 - FIRST_STEP_DELAY);

  localparam logic [STEP_W-1:0] LAST_STEP_D64 = STEP_W'(D_MAX / 2 / PAIR - 1);
  localparam logic [STEP_W-1:0] LAST_STEP_D128 = STEP_W'(D_MAX / PAIR - 1);
  localparam logic [SLICE_IDX_W-1:0] LAST_SLICE_D64 = SLICE_IDX_W'(SLICES_PER_ROW - 1);
  localparam logic [SLICE_IDX_W-1:0] LAST_SLICE_D128 = SLICE_IDX_W'(2 * SLICES_PER_ROW - 1);
  localparam logic [HALF_SLOT_W-1:0] LAST_HALF_SLOT = HALF_SLOT_W'(N_HALF_SLOTS - 1);

  // A slice read and the block it belongs to, carried down the step pipeline
  typedef struct packed {
    logic               valid;
    logic               first;   // first slice of the block
    logic               last;    // last slice of the block
    att_blk_t           blk;
    logic               q_e5m2;
    logic               k_e5m2;
    logic [G_MAX-1:0]   q_nan;
    logic               half;
    logic [SLICE_W-1:0] slice;
  } slice_step_t;

  // What the smx needs of a block besides its scores
  typedef struct packed {
    att_blk_t         blk;
    logic [G_MAX-1:0] q_nan;
    logic             k_nan;
  } blk_info_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
  } step_t;

  typedef struct packed {
    att_blk_t             blk;
    logic [ROW_SEL_W-1:0] row;
    logic [GROUP_W-1:0]   group;
    logic                 q_nan;
    logic                 k_nan;
  } beat_t;

  // Q BANKS
  // Rows are written whole as they arrive. A bank is held from its first row or its
  // close until the last block of its command has read its last Q slice.
  mxu_pkg::row_data_t [  N_BANKS-1:0][  G_MAX-1:0][Q_HALVES-1:0] q_mem_r;
  logic               [  N_BANKS-1:0]                            q_held_r;
  logic               [  N_BANKS-1:0]                            q_closed_r;
  logic               [  N_BANKS-1:0][COUNT_W-1:0]               q_expect_r;
  logic               [  N_BANKS-1:0][COUNT_W-1:0]               q_count_r;
  logic               [  N_BANKS-1:0][  G_MAX-1:0]               q_nan_r;
  logic               [  N_BANKS-1:0]                            q_ready;
  logic               [  N_BANKS-1:0]                            q_release;
  logic                                                          q_row_nan;
  // A faulted Q row is written and counted like any other, so that the bank closes.
  // The command's report carries the fault.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                          q_fault;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               [ROW_SEL_W-1:0]                            q_row;
  logic                                                          q_half;

  assign q_fault = i_q_rsp.fault;
  assign q_row   = i_q_rsp.dest.token[TOKEN_W-1-:ROW_SEL_W];
  assign q_half  = i_q_rsp.dest.token[0];

  always_comb begin
    q_row_nan = 1'b0;
    for (int b = 0; b < mxu_pkg::ROW_BYTES; b++) begin
      q_row_nan |= fp8_nonfinite(i_q_rsp.data[8*b+:8], i_ctx[i_q_rsp.bank].q_e5m2);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < N_BANKS; bank++) begin
      for (int row = 0; row < G_MAX; row++) begin
        for (int half = 0; half < Q_HALVES; half++) begin
          if (i_q_rsp.valid && i_q_rsp.bank == bank[0] && q_row == row[ROW_SEL_W-1:0] &&
              q_half == half[0]) begin
            q_mem_r[bank][row][half] <= i_q_rsp.data;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < N_BANKS; bank++) begin
      if (!i_rst_n || i_flush || q_release[bank]) begin
        q_held_r[bank]   <= 1'b0;
        q_closed_r[bank] <= 1'b0;
        q_expect_r[bank] <= '0;
        q_count_r[bank]  <= '0;
        q_nan_r[bank]    <= '0;
      end else begin
        if (i_q_rsp.valid && i_q_rsp.bank == bank[0]) begin
          q_held_r[bank]  <= 1'b1;
          q_count_r[bank] <= q_count_r[bank] + COUNT_W'(1);
          if (q_row_nan) begin
            q_nan_r[bank][q_row] <= 1'b1;
          end
        end
        if (i_q_close.valid && i_q_close.bank == bank[0]) begin
          q_held_r[bank]   <= 1'b1;
          q_closed_r[bank] <= 1'b1;
          q_expect_r[bank] <= i_q_close.count;
        end
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < N_BANKS; bank++) begin
      q_ready[bank] = q_closed_r[bank] && q_count_r[bank] == q_expect_r[bank];
    end
  end

  assign o_q_free = ~q_held_r;

  // SCALES
  // The context of a bank holds still while its command runs, so the normalized scale
  // is simply sampled every cycle.
  scale_t [N_BANKS-1:0] scale_r;

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < N_BANKS; bank++) begin
      scale_r[bank] <= scale_normalize(i_ctx[bank].score_scale);
    end
  end

  // BLOCK START
  // The first slice is read in the start cycle itself, so blocks follow with no gap.
  logic                          rd_busy_r;
  logic        [     STEP_W-1:0] rd_cycle_r;
  logic        [HALF_SLOT_W-1:0] run_start_r;
  slice_step_t                   run_r;
  logic        [SLICE_IDX_W-1:0] rd_index;
  logic        [SLICE_IDX_W-1:0] last_index;
  logic        [HALF_SLOT_W-1:0] rd_slot;
  logic                          start;
  logic                          start_room;
  logic                          cells_pending;
  logic                          read_now;
  logic                          rd_done;
  slice_step_t                   run_nxt;
  slice_step_t                   rd_step;
  logic        [      G_MAX-1:0] row_mask;
  // Only the formats, G and the scale of the context are read.
  /* verilator lint_off UNUSEDSIGNAL */
  att_ctx_t                      head_ctx;
  /* verilator lint_on UNUSEDSIGNAL */

  step_t                         dstep_r;
  step_t                         pstep_r;
  slice_step_t                   rd1_r;
  slice_step_t                   rd2_r;
  // The second step of a slice reads only the valid, last and format fields of its
  // copy, and synthesis drops the others.
  /* verilator lint_off UNUSEDSIGNAL */
  slice_step_t                   rd3_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          acc_done_r;
  logic                          drain_full_r;
  logic        [     BEAT_W-1:0] read_beat_r;
  logic                          capture;
  logic                          advance;

  assign head_ctx = i_ctx[i_k_head.blk.bank];

  always_comb begin
    for (int row = 0; row < G_MAX; row++) begin
      row_mask[row] = G_W'(row) < head_ctx.g;
    end
  end

  assign cells_pending = rd1_r.valid || rd2_r.valid || rd3_r.valid || dstep_r.valid ||
      pstep_r.valid || acc_done_r;
  assign start_room = !cells_pending || !drain_full_r || read_beat_r >= START_BEAT;
  assign start = i_rst_n && !i_flush && !rd_busy_r && i_k_head.valid &&
      q_ready[i_k_head.blk.bank] && start_room;

  always_comb begin
    run_nxt        = '0;
    run_nxt.valid  = 1'b1;
    run_nxt.blk    = i_k_head.blk;
    run_nxt.q_e5m2 = head_ctx.q_e5m2;
    run_nxt.k_e5m2 = head_ctx.k_e5m2;
    run_nxt.q_nan  = q_nan_r[i_k_head.blk.bank] & row_mask;
  end

  // SLICE READS
  assign read_now = start || (rd_busy_r && !rd_cycle_r[0]);
  assign rd_index = start ? '0 : rd_cycle_r[STEP_W-1:1];
  assign last_index = (start ? i_k_head.blk.d128 : run_r.blk.d128) ? LAST_SLICE_D128 :
      LAST_SLICE_D64;
  assign rd_done = rd_busy_r && rd_cycle_r == (run_r.blk.d128 ? LAST_STEP_D128 : LAST_STEP_D64);

  always_comb begin
    rd_slot = start ? i_k_head.start : run_start_r;
    if (rd_index[SLICE_W]) begin
      rd_slot = (rd_slot == LAST_HALF_SLOT) ? '0 : rd_slot + HALF_SLOT_W'(1);
    end
  end

  always_comb begin
    rd_step       = start ? run_nxt : run_r;
    rd_step.valid = read_now;
    rd_step.first = rd_index == '0;
    rd_step.last  = rd_index == last_index;
    rd_step.half  = rd_index[SLICE_W];
    rd_step.slice = rd_index[SLICE_W-1:0];
  end

  assign o_k_rd.valid = read_now;
  assign o_k_rd.slot  = rd_slot;
  assign o_k_rd.slice = rd_index[SLICE_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rd_busy_r  <= 1'b0;
      rd_cycle_r <= '0;
    end else if (start) begin
      rd_busy_r  <= 1'b1;
      rd_cycle_r <= STEP_W'(1);
    end else if (rd_busy_r) begin
      rd_busy_r  <= !rd_done;
      rd_cycle_r <= rd_cycle_r + STEP_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      run_r       <= run_nxt;
      run_start_r <= i_k_head.start;
    end
  end

  // STEP PIPELINE
  // A slice arrives the cycle after its read and feeds two steps, one per byte pair.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rd1_r   <= '0;
      rd2_r   <= '0;
      rd3_r   <= '0;
      dstep_r <= '0;
      pstep_r <= '0;
    end else begin
      rd1_r         <= rd_step;
      rd2_r         <= rd1_r;
      rd3_r         <= rd2_r;
      dstep_r.valid <= rd2_r.valid || rd3_r.valid;
      dstep_r.first <= rd2_r.valid && rd2_r.first;
      dstep_r.last  <= rd3_r.valid && rd3_r.last;
      pstep_r       <= dstep_r;
    end
  end

  // The bank's last Q slice is captured with the last K slice, so both are released here.
  assign o_k_release = rd1_r.valid && rd1_r.last;

  always_comb begin
    for (int bank = 0; bank < N_BANKS; bank++) begin
      q_release[bank] = o_k_release && rd1_r.blk.last && rd1_r.blk.bank == bank[0];
    end
  end

  // SLICE REGISTERS
  att_slice_t                             k_slice_r;
  logic       [G_MAX-1:0][SLICE_BITS-1:0] q_slice_r;

  // Rows at or above G read as zero. The command never loads them, and after reset their
  // unknown words would reach the row sums that smx shares between rows.
  always_ff @(posedge i_clk) begin
    if (rd1_r.valid) begin
      k_slice_r <= i_k_rd_data;
      for (int row = 0; row < G_MAX; row++) begin
        if (G_W'(row) < i_ctx[rd1_r.blk.bank].g) begin
          q_slice_r[row] <=
              q_mem_r[rd1_r.blk.bank][row][rd1_r.half][SLICE_BITS*rd1_r.slice+:SLICE_BITS];
        end else begin
          q_slice_r[row] <= '0;
        end
      end
    end
  end

  // DECODE
  logic                                   dec_pair;
  logic                                   dec_q_e5m2;
  logic                                   dec_k_e5m2;
  fp8_opnd_t [       G_MAX-1:0][PAIR-1:0] q_dec_r;
  fp8_opnd_t [BLOCK_TOKENS-1:0][PAIR-1:0] k_dec_r;

  assign dec_pair   = rd3_r.valid;
  assign dec_q_e5m2 = rd3_r.valid ? rd3_r.q_e5m2 : rd2_r.q_e5m2;
  assign dec_k_e5m2 = rd3_r.valid ? rd3_r.k_e5m2 : rd2_r.k_e5m2;

  always_ff @(posedge i_clk) begin
    if (rd2_r.valid || rd3_r.valid) begin
      for (int e = 0; e < PAIR; e++) begin
        for (int row = 0; row < G_MAX; row++) begin
          q_dec_r[row][e] <= fp8_decode(q_slice_r[row][8*(PAIR*dec_pair+e)+:8], dec_q_e5m2);
        end
        for (int token = 0; token < BLOCK_TOKENS; token++) begin
          k_dec_r[token][e] <= fp8_decode(k_slice_r[token][8*(PAIR*dec_pair+e)+:8], dec_k_e5m2);
        end
      end
    end
  end

  // K NAN
  // Every byte of every unmasked token passes through the slice register once.
  logic      k_nan_now;
  logic      k_nan_acc_r;
  logic      k_nan_block;
  blk_info_t acc_info_r;

  always_comb begin
    k_nan_now = 1'b0;
    for (int token = 0; token < BLOCK_TOKENS; token++) begin
      for (int b = 0; b < SLICE_BYTES; b++) begin
        k_nan_now |= rd2_r.blk.mask[token] && fp8_nonfinite(k_slice_r[token][8*b+:8], rd2_r.k_e5m2);
      end
    end
  end

  assign k_nan_block = (!rd2_r.first && k_nan_acc_r) || k_nan_now;

  always_ff @(posedge i_clk) begin
    if (rd2_r.valid) begin
      k_nan_acc_r <= k_nan_block;
    end
  end

  // The previous block left the accumulators by this block's first step, long before
  // this block's last slice.
  always_ff @(posedge i_clk) begin
    if (rd2_r.valid && rd2_r.last) begin
      acc_info_r.blk   <= rd2_r.blk;
      acc_info_r.q_nan <= rd2_r.q_nan;
      acc_info_r.k_nan <= k_nan_block;
    end
  end

  // SCORE CELLS
  acc_t [G_MAX-1:0][BLOCK_TOKENS-1:0] cell_sum;
  acc_t [G_MAX-1:0][BLOCK_TOKENS-1:0] cell_carry;
  logic                               cells_busy;

  assign cells_busy = dstep_r.valid || pstep_r.valid;

  for (genvar row = 0; row < G_MAX; row++) begin : g_row
    for (genvar token = 0; token < BLOCK_TOKENS; token++) begin : g_token
      mxu_att_qk_cell u_cell (
          .i_clk    (i_clk),
          .i_rst_n  (i_rst_n),
          .i_scan_en(i_scan_en),
          .i_gate_en(i_gate_en),
          .i_busy   (cells_busy),
          .i_step   (pstep_r.valid),
          .i_load   (pstep_r.first),
          .i_capture(capture),
          .i_q      (q_dec_r[row]),
          .i_k      (k_dec_r[token]),
          .o_sum    (cell_sum[row][token]),
          .o_carry  (cell_carry[row][token])
      );
    end
  end

  // ACCUMULATOR HANDOFF
  logic drain_last_read;

  assign drain_last_read = drain_full_r && read_beat_r == BEAT_W'(BEATS - 1) && advance;
  assign capture = acc_done_r && (!drain_full_r || drain_last_read);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      acc_done_r <= 1'b0;
    end else if (pstep_r.valid && pstep_r.last) begin
      acc_done_r <= 1'b1;
    end else if (capture) begin
      acc_done_r <= 1'b0;
    end
  end

  // DRAIN
  blk_info_t                 drain_info_r;
  logic      [ROW_SEL_W-1:0] read_row;
  logic      [  GROUP_W-1:0] read_group;
  beat_t                     read_beat;

  assign read_row   = read_beat_r[BEAT_W-1-:ROW_SEL_W];
  assign read_group = read_beat_r[GROUP_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      drain_full_r <= 1'b0;
      read_beat_r  <= '0;
    end else if (capture) begin
      drain_full_r <= 1'b1;
      read_beat_r  <= '0;
    end else if (drain_full_r && advance) begin
      drain_full_r <= read_beat_r != BEAT_W'(BEATS - 1);
      read_beat_r  <= read_beat_r + BEAT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (capture) begin
      drain_info_r <= acc_info_r;
    end
  end

  always_comb begin
    read_beat.blk   = drain_info_r.blk;
    read_beat.row   = read_row;
    read_beat.group = read_group;
    read_beat.q_nan = drain_info_r.q_nan[read_row];
    read_beat.k_nan = drain_info_r.k_nan;
  end

  // ROUND LANES
  logic  [SCORES_PER_BEAT-1:0] lane_valid;
  fp32_t [SCORES_PER_BEAT-1:0] lane_t;

  for (genvar lane = 0; lane < SCORES_PER_BEAT; lane++) begin : g_lane
    mxu_att_qk_round u_round (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_flush  (i_flush),
        .i_advance(advance),
        .i_valid  (drain_full_r),
        .i_sum    (cell_sum[read_row][SCORES_PER_BEAT*read_group+lane]),
        .i_carry  (cell_carry[read_row][SCORES_PER_BEAT*read_group+lane]),
        .i_scale  (scale_r[drain_info_r.blk.bank]),
        .o_valid  (lane_valid[lane]),
        .o_t      (lane_t[lane])
    );
  end

  // BEAT PIPELINE
  // Only a first beat waits for i_score_ready, and the whole drain holds behind it.
  logic  [LANE_LATENCY-1:0] beat_valid_r;
  beat_t [LANE_LATENCY-1:0] beat_r;
  beat_t                    out_beat;
  logic                     out_valid;
  logic                     out_first;

  assign out_valid = beat_valid_r[LANE_LATENCY-1];
  assign out_beat  = beat_r[LANE_LATENCY-1];
  assign out_first = out_beat.row == '0 && out_beat.group == '0;
  assign advance   = !(out_valid && out_first && !i_score_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      beat_valid_r <= '0;
    end else if (advance) begin
      beat_valid_r <= {beat_valid_r[LANE_LATENCY-2:0], drain_full_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      beat_r <= {beat_r[LANE_LATENCY-2:0], read_beat};
    end
  end

  always_comb begin
    o_score.valid = out_valid && advance;
    o_score.blk   = out_beat.blk;
    o_score.row   = out_beat.row;
    o_score.group = out_beat.group;
    o_score.q_nan = out_beat.q_nan;
    o_score.k_nan = out_beat.k_nan;
    o_score.t     = lane_t;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_read_needs_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_k_rd.valid |-> i_k_head.valid);

  a_head_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      rd_busy_r |-> i_k_head.valid && i_k_head.start == run_start_r &&
      i_k_head.blk == run_r.blk);

  a_q_ready_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> q_held_r[i_k_head.blk.bank]);

  a_q_row_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_q_rsp.valid |-> !(q_closed_r[i_q_rsp.bank] &&
      q_count_r[i_q_rsp.bank] == q_expect_r[i_q_rsp.bank]));

  a_q_close_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_q_close.valid |-> !q_closed_r[i_q_close.bank]);

  a_q_token_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_q_rsp.valid |-> {1'b0, q_row} < i_ctx[i_q_rsp.bank].g &&
      (!q_half || i_ctx[i_q_rsp.bank].d128));

  a_scale_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start |-> scale_r[i_k_head.blk.bank] == scale_normalize(
      head_ctx.score_scale
  ));

  a_no_lost_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pstep_r.valid && pstep_r.first |-> !acc_done_r || capture);

  a_steps_alternate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rd2_r.valid && rd3_r.valid));

  a_no_stall_after_first_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drain_full_r && read_beat_r > BEAT_W'(LANE_LATENCY) |-> advance);

  a_beats_consecutive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_score.valid && !(o_score.row == ROW_SEL_W'(G_MAX - 1) && o_score.group == '1) |=>
      o_score.valid && o_score.blk == $past(
      o_score.blk
  ) && {o_score.row, o_score.group} == $past(
      {o_score.row, o_score.group}
  ) + 1'b1);

  a_lanes_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_valid == {SCORES_PER_BEAT{out_valid}});

  a_release_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_k_release |=> !o_k_release);
`endif

endmodule
