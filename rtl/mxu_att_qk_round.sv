// Score lane: resolves one carry-save score, rounds it to FP32 and multiplies it by the scale.
module mxu_att_qk_round
  import mxu_att_pkg::*;
  import mxu_att_qk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_advance, // every stage moves

    input logic   i_valid,
    input acc_t   i_sum,
    input acc_t   i_carry,
    input scale_t i_scale,

    output logic  o_valid,
    output fp32_t o_t
);

  localparam int STAGES = 6;
  localparam int HALF_W = FP32_SIG_W / 2;
  localparam int PART_W = FP32_SIG_W + HALF_W;
  localparam int PRODUCT_W = 2 * FP32_SIG_W;
  localparam int SUB_SHIFT_W = 5;
  localparam int LOW_W = MAG_W - FP32_SIG_W - 1;  // below the guard bit of s
  localparam logic signed [EXP_W-1:0] S_EXP_TOP = EXP_W'(MAG_W - 1 + ACC_LSB_EXP);
  localparam logic signed [EXP_W-1:0] EXP_INF = EXP_W'(2 ** FP32_EXP_W - 1);
  localparam logic [SUB_SHIFT_W-1:0] SUB_SHIFT_MAX = '1;

  // Candidate rounding of t for one position of the product's leading bit
  typedef struct packed {
    logic infinite;
    logic [SUB_SHIFT_W-1:0] shift;      // right shift into the subnormal range
    logic [FP32_EXP_W-1:0]  exp_field;
  } t_place_t;

  function automatic t_place_t place(logic signed [EXP_W-1:0] exp_biased);
    t_place_t                result;
    logic signed [EXP_W-1:0] shift_full;
    result.infinite = exp_biased >= EXP_INF;
    shift_full = EXP_W'(1) - exp_biased;
    if (exp_biased >= EXP_W'(1)) begin
      result.shift = '0;
      result.exp_field = exp_biased[FP32_EXP_W-1:0];
    end else begin
      result.shift = (shift_full > EXP_W'(SUB_SHIFT_MAX)) ? SUB_SHIFT_MAX :
          shift_full[SUB_SHIFT_W-1:0];
      result.exp_field = '0;
    end
    return result;
  endfunction

  // STAGE VALIDS
  logic [STAGES-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else if (i_advance) begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  // STAGE 0: DRAIN READ
  acc_t   in_sum_r;
  acc_t   in_carry_r;
  scale_t in_scale_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      in_sum_r   <= i_sum;
      in_carry_r <= i_carry;
      in_scale_r <= i_scale;
    end
  end

  // STAGE 1: CARRY-PROPAGATE AND MAGNITUDE
  // Both s + c and s + c - 1 are formed at once. A negative sum has the magnitude
  // ~(s + c - 1), so no second add follows the sign.
  acc_t               total;
  logic   [MAG_W-1:0] less_one;
  acc_t               either;
  logic               neg;
  logic               zero;
  logic   [MAG_W-1:0] magnitude;

  logic   [MAG_W-1:0] mag1_r;
  logic               neg1_r;
  logic               zero1_r;
  scale_t             scale1_r;

  assign either = {in_sum_r[ACC_W-2:0] | in_carry_r[ACC_W-2:0], 1'b0};
  assign total = in_sum_r + in_carry_r;
  assign less_one = ~(in_sum_r[MAG_W-1:0] ^ in_carry_r[MAG_W-1:0]) + either[MAG_W-1:0];
  assign neg = total[ACC_W-1];
  assign magnitude = neg ? ~less_one : total[MAG_W-1:0];
  assign zero = (in_sum_r ^ in_carry_r) == either;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      mag1_r   <= magnitude;
      neg1_r   <= neg;
      zero1_r  <= zero;
      scale1_r <= in_scale_r;
    end
  end

  // STAGE 2: NORMALIZE S
  logic        [LEAD_COUNT_W-1:0] lz;
  logic        [       MAG_W-1:0] norm;

  logic        [  FP32_SIG_W-1:0] sig2_r;
  logic                           guard2_r;
  logic                           sticky2_r;
  logic signed [       EXP_W-1:0] exp2_r;
  logic                           neg2_r;
  logic                           zero2_r;
  scale_t                         scale2_r;

  assign lz   = leading_zeros({mag1_r, {(LEAD_W - MAG_W) {1'b1}}});
  assign norm = mag1_r << lz;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      sig2_r    <= norm[MAG_W-1-:FP32_SIG_W];
      guard2_r  <= norm[LOW_W];
      sticky2_r <= |norm[LOW_W-1:0];
      exp2_r    <= S_EXP_TOP - EXP_W'(lz);
      neg2_r    <= neg1_r;
      zero2_r   <= zero1_r;
      scale2_r  <= scale1_r;
    end
  end

  // STAGE 3: PARTIAL PRODUCTS
  // The round-up of s is not added here. It enters the next stage as one more
  // multiple of the scale significand, so s x scale stays exact.
  logic        [    PART_W-1:0] part_lo3_r;
  logic        [    PART_W-1:0] part_hi3_r;
  logic        [FP32_SIG_W-1:0] scale_sig3_r;
  logic                         s_up3_r;
  logic signed [     EXP_W-1:0] exp3_r;
  logic                         sign3_r;
  logic                         zero3_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      part_lo3_r   <= PART_W'(sig2_r) * PART_W'(scale2_r.sig[HALF_W-1:0]);
      part_hi3_r   <= PART_W'(sig2_r) * PART_W'(scale2_r.sig[FP32_SIG_W-1:HALF_W]);
      scale_sig3_r <= scale2_r.sig;
      s_up3_r      <= guard2_r && (sticky2_r || sig2_r[0]);
      exp3_r       <= exp2_r + scale2_r.exp + EXP_W'(FP32_BIAS);
      sign3_r      <= neg2_r ^ scale2_r.sign;
      zero3_r      <= zero2_r || scale2_r.zero;
    end
  end

  // STAGE 4: PRODUCT
  // The product lies in [2^46, 2^48). Both placements of its leading bit are prepared.
  logic     [PRODUCT_W-1:0] product;

  logic     [PRODUCT_W-1:0] product4_r;
  t_place_t                 place_low4_r;
  t_place_t                 place_high4_r;
  logic                     sign4_r;
  logic                     zero4_r;

  assign product = PRODUCT_W'(part_lo3_r) + (PRODUCT_W'(part_hi3_r) << HALF_W) +
      (s_up3_r ? PRODUCT_W'(scale_sig3_r) : '0);

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      product4_r    <= product;
      place_low4_r  <= place(exp3_r);
      place_high4_r <= place(exp3_r + EXP_W'(1));
      sign4_r       <= sign3_r;
      zero4_r       <= zero3_r;
    end
  end

  // STAGE 5: ROUND T
  logic                     lead;
  logic     [PRODUCT_W-1:0] aligned;
  t_place_t                 placement;
  logic     [PRODUCT_W-1:0] shifted;
  logic                     lost;
  logic                     t_sticky;
  logic                     t_up;
  logic     [   FP32_W-2:0] t_magnitude;
  fp32_t                    t_nxt;
  fp32_t                    t_r;

  assign lead = product4_r[PRODUCT_W-1];
  assign aligned = lead ? product4_r : {product4_r[PRODUCT_W-2:0], 1'b0};
  assign placement = lead ? place_high4_r : place_low4_r;
  assign shifted = aligned >> placement.shift;
  assign lost = |(aligned & ~({PRODUCT_W{1'b1}} << placement.shift));
  assign t_sticky = lost || |shifted[FP32_SIG_W-2:0];
  assign t_up = shifted[FP32_SIG_W-1] && (t_sticky || shifted[FP32_SIG_W]);
  assign t_magnitude = {placement.exp_field, shifted[PRODUCT_W-2-:FP32_FRAC_W]} +
      (FP32_W - 1)'(t_up);

  always_comb begin
    if (zero4_r) begin
      t_nxt = {sign4_r, {(FP32_W - 1) {1'b0}}};
    end else if (placement.infinite) begin
      t_nxt = {sign4_r, {FP32_EXP_W{1'b1}}, {FP32_FRAC_W{1'b0}}};
    end else begin
      t_nxt = {sign4_r, t_magnitude};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      t_r <= t_nxt;
    end
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_t = t_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[1] && !zero1_r |-> norm[MAG_W-1]);

  a_zero_agrees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[0] |-> zero == (total == '0));

  a_product_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[4] && !zero4_r |-> product4_r[PRODUCT_W-1] || product4_r[PRODUCT_W-2]);

  a_advance_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_advance));
`endif

endmodule
