// FP8 lane placement into the exact window and per-output side data.
module mxu_fpal
  import mxu_pkg::*;
  import mxu_dp_pkg::*;
// The size parameters take their defaults from package constants of the same name.
/* verilator lint_off VARHIDDEN */
#(
    parameter int LANES = mxu_pkg::LANES
) (
    /* verilator lint_on VARHIDDEN */
    input logic i_clk,
    input logic i_rst_n,
    input logic i_side_en,  // FP step
    input logic i_load,  // step 0 of a chain

    input fp_class_t [LANES-1:0]             i_a_fp,
    input fp_class_t [LANES-1:0]             i_b_fp,
    input logic      [LANES-1:0][LANE_W-1:0] i_lane_sum,
    input logic      [LANES-1:0][LANE_W-1:0] i_lane_carry,

    output logic     [2*LANES-1:0][WIN_W-1:0] o_row,
    output fp_side_t                          o_side
);

  localparam logic [OFFSET_W-1:0] OFFSET_MAX = 14;  // E5M2, 7 + 7

  // PLACEMENT
  // The carry vector goes in with its top bit inverted and sign-extended, which
  // subtracts LANE_BIAS from the pair and keeps the window free of a constant row.
  logic [LANES-1:0][OFFSET_W-1:0] offset;
  logic [LANES-1:0][   WIN_W-1:0] sum_wide;
  logic [LANES-1:0][   WIN_W-1:0] carry_wide;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_place
    logic [LANE_W-1:0] carry_unbiased;

    assign offset[lane] = OFFSET_W'(i_a_fp[lane].q) + OFFSET_W'(i_b_fp[lane].q);
    assign carry_unbiased = i_lane_carry[lane] ^ LANE_BIAS;
    assign sum_wide[lane] = WIN_W'(i_lane_sum[lane]);
    assign carry_wide[lane] = {{(WIN_W - LANE_W) {carry_unbiased[LANE_W-1]}}, carry_unbiased};
    assign o_row[2*lane] = sum_wide[lane] << {offset[lane], 2'b00};
    assign o_row[2*lane+1] = carry_wide[lane] << {offset[lane], 2'b00};
  end

  // PRODUCT CLASS
  logic [LANES-1:0][EXP_SUM_W-1:0] exp_sum;
  logic [LANES-1:0] prod_nan;
  logic [LANES-1:0] prod_invalid;
  logic [LANES-1:0] prod_pos_inf;
  logic [LANES-1:0] prod_neg_inf;
  logic [LANES-1:0] prod_neg_zero;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic a_finite_nz;
      logic b_finite_nz;
      logic any_nan;
      logic any_inf;
      logic any_zero;
      logic sign;

      a_finite_nz = !i_a_fp[lane].zero && !i_a_fp[lane].nan && !i_a_fp[lane].infinity;
      b_finite_nz = !i_b_fp[lane].zero && !i_b_fp[lane].nan && !i_b_fp[lane].infinity;
      any_nan = i_a_fp[lane].nan || i_b_fp[lane].nan;
      any_inf = i_a_fp[lane].infinity || i_b_fp[lane].infinity;
      any_zero = i_a_fp[lane].zero || i_b_fp[lane].zero;
      sign = i_a_fp[lane].sign ^ i_b_fp[lane].sign;

      exp_sum[lane] = (a_finite_nz && b_finite_nz) ?
          EXP_SUM_W'(i_a_fp[lane].exp) + EXP_SUM_W'(i_b_fp[lane].exp) : '0;
      prod_nan[lane] = any_nan;
      prod_invalid[lane] = (i_a_fp[lane].infinity && i_b_fp[lane].zero) ||
          (i_a_fp[lane].zero && i_b_fp[lane].infinity);
      prod_pos_inf[lane] = any_inf && !any_nan && !any_zero && !sign;
      prod_neg_inf[lane] = any_inf && !any_nan && !any_zero && sign;
      prod_neg_zero[lane] = any_zero && !any_nan && !any_inf && sign;
    end
  end

  // SIDE REGISTERS
  fp_side_t side_r;
  fp_side_t side_base;
  fp_side_t side_nxt;

  always_comb begin
    side_base = side_r;
    if (i_load) begin
      side_base = '0;
      side_base.all_neg_zero = 1'b1;
    end

    side_nxt = side_base;
    for (int lane = 0; lane < LANES; lane++) begin
      if (exp_sum[lane] > side_nxt.max_exp) begin
        side_nxt.max_exp = exp_sum[lane];
      end
    end
    side_nxt.nan_in = side_base.nan_in || (|prod_nan);
    side_nxt.invalid = side_base.invalid || (|prod_invalid);
    side_nxt.pos_inf = side_base.pos_inf || (|prod_pos_inf);
    side_nxt.neg_inf = side_base.neg_inf || (|prod_neg_inf);
    side_nxt.all_neg_zero = side_base.all_neg_zero && (&prod_neg_zero);
  end

  // A zero product can still set a sticky bit, so these registers are never gated.
  always_ff @(posedge i_clk) begin
    if (i_side_en) begin
      side_r <= side_nxt;
    end
  end

  assign o_side = side_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic side_known_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_known_r <= 1'b0;
    end else if (i_side_en && i_load) begin
      side_known_r <= 1'b1;
    end
  end

  a_neg_zero_has_no_exp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      side_known_r && o_side.all_neg_zero |-> o_side.max_exp == '0);

  a_neg_zero_has_no_special :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      side_known_r && o_side.all_neg_zero |->
      !o_side.nan_in && !o_side.invalid && !o_side.pos_inf && !o_side.neg_inf);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
    a_offset_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_side_en |-> offset[lane] <= OFFSET_MAX);
  end
`endif

endmodule
