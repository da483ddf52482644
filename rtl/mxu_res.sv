// Result stage: drain capture, C add and FP32 rounding, and the four accumulator tiles.
module mxu_res
  import mxu_pkg::*;
#(
    // The sizes shadow the package defaults so that reduced arrays can be built
    /* verilator lint_off VARHIDDEN */
    parameter int ROWS = mxu_pkg::ROWS,
    parameter int COLS = mxu_pkg::COLS
    /* verilator lint_on VARHIDDEN */
) (
    input logic i_clk,
    input logic i_rst_n,

    // DRAIN FROM THE ARRAY
    // Only the step, the format and valid are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input arr_ctl_t                      i_arr_ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    input drain_t                        i_drain,
    input pe_out_t  [ROWS-1:0][COLS-1:0] i_pe,

    // TILE PORTS
    input  czero_t        i_czero,
    input  crow_rd_t      i_crow_rd,
    output crow_rd_data_t o_crow_rd_data,
    input  crow_wr_t      i_crow_wr,

    output fflags_t o_fflags_set
);

  localparam int HALF = ROWS / 2;

  typedef logic [WORD_W-1:0] word_t;

  typedef struct packed {
    logic    valid;
    logic    upper;
    c_tile_t c_tile;
  } beat_t;

  word_t   [N_C_TILES-1:0][ROWS-1:0][COLS-1:0] tiles;
  word_t   [     ROWS-1:0][COLS-1:0]           drain_c;

  // UPPER BEAT CAPTURE
  // Rows 0..HALF-1 enter the lanes straight from the accumulators and the tile in the
  // drain cycle. The upper rows wait here for one cycle and enter the same lanes next.
  logic                                        upper_valid_r;
  c_tile_t                                     upper_tile_r;
  pe_out_t [     HALF-1:0][COLS-1:0]           upper_pe_r;
  word_t   [     HALF-1:0][COLS-1:0]           upper_c_r;

  assign drain_c = tiles[i_drain.c_tile];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upper_valid_r <= 1'b0;
    end else begin
      upper_valid_r <= i_drain.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_drain.valid) begin
      upper_tile_r <= i_drain.c_tile;
      upper_pe_r   <= i_pe[ROWS-1:HALF];
      upper_c_r    <= drain_c[ROWS-1:HALF];
    end
  end

  // LANE FORMAT
  // One flop per lane row drives the format, because a single net into all the lanes
  // misses the cycle. Beat 0 starts in the drain cycle, so the copies load from the op's
  // last array step one cycle earlier and hold through beat 1. The next op reaches its
  // last step 16 cycles later at the earliest. The copies are equal, so every one is
  // marked keep to stop synthesis from merging them back into a single flop.
  logic last_step;
  fmt_e [HALF-1:0] lane_fmt;

  assign last_step = i_arr_ctl.valid && i_arr_ctl.step == step_t'(STEPS - 1);

  for (genvar r = 0; r < HALF; r++) begin : g_fmt_row
    fmt_e fmt_r;

    (* keep *)
    always_ff @(posedge i_clk) begin
      if (last_step) begin
        fmt_r <= i_arr_ctl.fmt;
      end
    end

    assign lane_fmt[r] = fmt_r;
  end

  // LANES
  beat_t                        lane_beat;
  logic    [HALF-1:0][COLS-1:0] lane_valid;
  word_t   [HALF-1:0][COLS-1:0] lane_result;
  fflags_t [HALF-1:0][COLS-1:0] lane_fflags;

  assign lane_beat.valid  = i_drain.valid || upper_valid_r;
  assign lane_beat.upper  = !i_drain.valid;
  assign lane_beat.c_tile = i_drain.valid ? i_drain.c_tile : upper_tile_r;

  for (genvar r = 0; r < HALF; r++) begin : g_lane_row
    for (genvar c = 0; c < COLS; c++) begin : g_lane_col
      mxu_res_lane u_lane (
          .i_clk   (i_clk),
          .i_rst_n (i_rst_n),
          .i_valid (lane_beat.valid),
          .i_fmt   (lane_fmt[r]),
          .i_pe    (i_drain.valid ? i_pe[r][c] : upper_pe_r[r][c]),
          .i_c     (i_drain.valid ? drain_c[r][c] : upper_c_r[r][c]),
          .o_valid (lane_valid[r][c]),
          .o_result(lane_result[r][c]),
          .o_fflags(lane_fflags[r][c])
      );
    end
  end

  // WRITE-BACK TIMING
  // The lanes take three cycles, so the lower rows land at the end of t+20 and the
  // upper rows at the end of t+21.
  beat_t beat1_r;
  beat_t beat2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat1_r.valid <= 1'b0;
      beat2_r.valid <= 1'b0;
    end else begin
      beat1_r.valid <= lane_beat.valid;
      beat2_r.valid <= beat1_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    beat1_r.upper  <= lane_beat.upper;
    beat1_r.c_tile <= lane_beat.c_tile;
    beat2_r.upper  <= beat1_r.upper;
    beat2_r.c_tile <= beat1_r.c_tile;
  end

  // FLAGS
  fflags_t lane_fflags_any;
  fflags_t lower_fflags_r;

  always_comb begin
    lane_fflags_any = '0;
    for (int r = 0; r < HALF; r++) begin
      for (int c = 0; c < COLS; c++) begin
        lane_fflags_any |= lane_fflags[r][c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat2_r.valid && !beat2_r.upper) begin
      lower_fflags_r <= lane_fflags_any;
    end
  end

  assign o_fflags_set = (beat2_r.valid && beat2_r.upper) ? (lower_fflags_r | lane_fflags_any) : '0;

  // ACCUMULATOR TILES
  for (genvar t = 0; t < N_C_TILES; t++) begin : g_tile
    mxu_res_ctile #(
        .ROWS(ROWS),
        .COLS(COLS)
    ) u_ctile (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_zero         (i_czero.valid && i_czero.c_tile == C_TILE_W'(t)),
        .i_row_wr       (i_crow_wr.valid && i_crow_wr.c_tile == C_TILE_W'(t)),
        .i_row_wr_row   (i_crow_wr.row),
        .i_row_wr_data  (i_crow_wr.data[COLS*WORD_W-1:0]),
        .i_beat_wr      (beat2_r.valid && beat2_r.c_tile == C_TILE_W'(t)),
        .i_beat_wr_upper(beat2_r.upper),
        .i_beat_wr_data (lane_result),
        .o_words        (tiles[t])
    );
  end

  // ROW READ PORT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_crow_rd_data.valid <= 1'b0;
      o_crow_rd_data.store <= 1'b0;
    end else begin
      o_crow_rd_data.valid <= i_crow_rd.valid;
      o_crow_rd_data.store <= i_crow_rd.valid && i_crow_rd.store;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_crow_rd.valid) begin
      o_crow_rd_data.row  <= i_crow_rd.row;
      o_crow_rd_data.data <= ROW_W'(tiles[i_crow_rd.c_tile][i_crow_rd.row]);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_drain_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drain.valid |-> !upper_valid_r && !beat1_r.valid);

  for (genvar r = 0; r < HALF; r++) begin : g_fmt_check
    a_fmt_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_drain.valid |-> lane_fmt[r] == i_drain.fmt);

    a_fmt_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) upper_valid_r |-> $stable(
        lane_fmt[r]
    ));
  end

  a_lane_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_valid == {(HALF * COLS) {beat2_r.valid}});

  a_read_row_in_tile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_crow_rd.valid |-> 32'(i_crow_rd.row) < ROWS);

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_drain.valid, i_czero.valid, i_crow_rd.valid, i_crow_wr.valid}
  ));

  a_fflags_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fflags_set != '0 |-> beat2_r.valid && beat2_r.upper);
`endif

endmodule
