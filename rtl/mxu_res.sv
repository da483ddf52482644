// Result stage: C add and FP32 rounding of the two drain beats in two halves, and the C tiles.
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
    input arr_ctl_t                        i_arr_ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    input drain_t                          i_drain_next,
    input pe_out_t  [ROWS/2-1:0][COLS-1:0] i_drain_bus,

    // TILE PORTS
    input  czero_t        i_czero,
    input  crow_rd_t      i_crow_rd,
    output crow_rd_data_t o_crow_rd_data,
    input  crow_wr_t      i_crow_wr,

    output fflags_t o_fflags_set
);

  localparam int PAIRS = ROWS / 2;
  localparam int LOW_PAIRS = PAIRS / 2;  // none at ROWS = 2
  localparam int SPLIT_ROW = 2 * LOW_PAIRS;  // first row of the high half

  typedef struct packed {
    logic    valid;
    logic    odd;
    c_tile_t c_tile;
  } beat_t;

  // BEAT TIMING
  // Beat 0 is the drain cycle and beat 1 the cycle after it, when beat1_r holds beat 0.
  // Beat 1 reads the odd C rows straight from the tile a cycle after the drain. No write
  // to that tile can land in between, because the scoreboard lands older writes before
  // the drain and younger ones after the odd rows are written back.
  drain_t beat0_r;
  beat_t  lane_beat;
  beat_t  beat1_r;
  beat_t  beat2_r;
  logic   odd_beat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat0_r.valid <= 1'b0;
    end else begin
      beat0_r.valid <= i_drain_next.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    beat0_r.c_tile <= i_drain_next.c_tile;
    beat0_r.fmt    <= i_drain_next.fmt;
  end

  assign odd_beat = beat1_r.valid && !beat1_r.odd;

  assign lane_beat.valid = beat0_r.valid || odd_beat;
  assign lane_beat.odd = !beat0_r.valid;
  assign lane_beat.c_tile = beat0_r.valid ? beat0_r.c_tile : beat1_r.c_tile;

  // The lanes take three cycles, so the even rows land at the end of t+20 and the odd
  // rows at the end of t+21.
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
    beat1_r.odd    <= lane_beat.odd;
    beat1_r.c_tile <= lane_beat.c_tile;
    beat2_r.odd    <= beat1_r.odd;
    beat2_r.c_tile <= beat1_r.c_tile;
  end

  // LANE CONTROLS
  // Every pair has its own copy of lane_beat, loaded from the drain a cycle ahead, because
  // one net from the drain flop into all the lanes and C row selects misses the cycle.
  // The copies are equal, so they are marked keep like the format copies below.
  logic    [PAIRS-1:0] lane_valid;
  logic    [PAIRS-1:0] lane_odd;
  c_tile_t [PAIRS-1:0] lane_c_tile;

  for (genvar p = 0; p < PAIRS; p++) begin : g_ctl_pair
    beat_t ctl_r;

    (* keep *)
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ctl_r.valid <= 1'b0;
      end else begin
        ctl_r.valid <= i_drain_next.valid || (ctl_r.valid && !ctl_r.odd);
      end
    end

    (* keep *)
    always_ff @(posedge i_clk) begin
      ctl_r.odd <= !i_drain_next.valid;
      if (i_drain_next.valid) begin
        ctl_r.c_tile <= i_drain_next.c_tile;
      end
    end

    assign lane_valid[p]  = ctl_r.valid;
    assign lane_odd[p]    = ctl_r.odd;
    assign lane_c_tile[p] = ctl_r.c_tile;
  end

  // LANE FORMAT
  // One flop per pair drives the format of its lanes, because a single net into all the
  // lanes misses the cycle. Beat 0 starts in the drain cycle, so the copies load from the
  // op's last array step one cycle earlier and hold through beat 1. The next op reaches
  // its last step 16 cycles later at the earliest. The copies are equal, so every one is
  // marked keep to stop synthesis from merging them back into a single flop.
  logic last_step;
  fmt_e [PAIRS-1:0] lane_fmt;

  assign last_step = i_arr_ctl.valid && i_arr_ctl.step == step_t'(STEPS - 1);

  for (genvar p = 0; p < PAIRS; p++) begin : g_fmt_pair
    fmt_e fmt_r;

    (* keep *)
    always_ff @(posedge i_clk) begin
      if (last_step) begin
        fmt_r <= i_arr_ctl.fmt;
      end
    end

    assign lane_fmt[p] = fmt_r;
  end

  // HALVES
  // Half 0 takes pairs 0..LOW_PAIRS-1 and half 1 the rest. An empty half reads as zero.
  logic    [1:0][COLS-1:0][WORD_W-1:0] half_rd_data;
  fflags_t [1:0]                       half_fflags;
  logic                                wr_high;
  logic                                rd_high;

  assign wr_high = int'(i_crow_wr.row) >= SPLIT_ROW;
  assign rd_high = int'(i_crow_rd.row) >= SPLIT_ROW;

  for (genvar h = 0; h < 2; h++) begin : g_half
    localparam int FIRST = (h == 0) ? 0 : LOW_PAIRS;
    localparam int COUNT = (h == 0) ? LOW_PAIRS : PAIRS - LOW_PAIRS;

    if (COUNT > 0) begin : g_lanes
      mxu_res_half #(
          .COLS      (COLS),
          .FIRST_PAIR(FIRST),
          .PAIRS     (COUNT)
      ) u_half (
          .i_clk          (i_clk),
          .i_rst_n        (i_rst_n),
          .i_lane_valid   (lane_valid[FIRST+:COUNT]),
          .i_lane_odd     (lane_odd[FIRST+:COUNT]),
          .i_lane_c_tile  (lane_c_tile[FIRST+:COUNT]),
          .i_lane_fmt     (lane_fmt[FIRST+:COUNT]),
          .i_drain_bus    (i_drain_bus[FIRST+:COUNT]),
          .i_wb_valid     (beat2_r.valid),
          .i_wb_odd       (beat2_r.odd),
          .i_wb_c_tile    (beat2_r.c_tile),
          .i_czero        (i_czero),
          .i_row_wr       (i_crow_wr.valid && wr_high == 1'(h)),
          .i_row_wr_c_tile(i_crow_wr.c_tile),
          .i_row_wr_row   (i_crow_wr.row),
          .i_row_wr_data  (i_crow_wr.data[COLS*WORD_W-1:0]),
          .i_row_rd       (i_crow_rd.valid && rd_high == 1'(h)),
          .i_row_rd_c_tile(i_crow_rd.c_tile),
          .i_row_rd_row   (i_crow_rd.row),
          .o_row_rd_data  (half_rd_data[h]),
          .o_fflags       (half_fflags[h])
      );
    end else begin : g_empty
      assign half_rd_data[h] = '0;
      assign half_fflags[h]  = '0;
    end
  end

  // FLAGS
  // The even rows' flags wait one cycle for the odd rows, and the op raises them once.
  fflags_t lane_fflags_any;
  fflags_t even_fflags_r;

  assign lane_fflags_any = half_fflags[0] | half_fflags[1];

  always_ff @(posedge i_clk) begin
    if (beat2_r.valid && !beat2_r.odd) begin
      even_fflags_r <= lane_fflags_any;
    end
  end

  assign o_fflags_set = (beat2_r.valid && beat2_r.odd) ? (even_fflags_r | lane_fflags_any) : '0;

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
      o_crow_rd_data.data <= ROW_W'(half_rd_data[rd_high]);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic wr_draining;
  logic zero_draining;

  // The drained tile is busy from beat 0 to the odd-row write-back
  assign wr_draining = (beat0_r.valid && beat0_r.c_tile == i_crow_wr.c_tile)
      || (beat1_r.valid && beat1_r.c_tile == i_crow_wr.c_tile)
      || (beat2_r.valid && beat2_r.c_tile == i_crow_wr.c_tile);
  assign zero_draining = (beat0_r.valid && beat0_r.c_tile == i_czero.c_tile)
      || (beat1_r.valid && beat1_r.c_tile == i_czero.c_tile)
      || (beat2_r.valid && beat2_r.c_tile == i_czero.c_tile);

  a_drain_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat0_r.valid |-> !beat1_r.valid);

  for (genvar p = 0; p < PAIRS; p++) begin : g_ctl_check
    a_ctl_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        lane_valid[p] == lane_beat.valid && (!lane_beat.valid
        || (lane_odd[p] == lane_beat.odd && lane_c_tile[p] == lane_beat.c_tile)));
  end

  a_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat2_r.valid && !beat2_r.odd |-> beat1_r.valid && beat1_r.odd
      && beat1_r.c_tile == beat2_r.c_tile);

  for (genvar p = 0; p < PAIRS; p++) begin : g_fmt_check
    a_fmt_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        beat0_r.valid |-> lane_fmt[p] == beat0_r.fmt);

    a_fmt_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) odd_beat |-> $stable(lane_fmt[p]));
  end

  a_no_write_while_draining :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_crow_wr.valid |-> !wr_draining);

  a_no_zero_while_draining :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_czero.valid |-> !zero_draining);

  a_read_row_in_tile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_crow_rd.valid |-> 32'(i_crow_rd.row) < ROWS);

  a_write_row_in_tile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_crow_wr.valid |-> 32'(i_crow_wr.row) < ROWS);

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_drain_next.valid, i_czero.valid, i_crow_rd.valid, i_crow_wr.valid}
  ));

  a_fflags_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fflags_set != '0 |-> beat2_r.valid && beat2_r.odd);
`endif

endmodule
