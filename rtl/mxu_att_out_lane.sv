// Output lane: FP32 product O x r, exact, rounded once to FP32 or BF16.
(* keep_hierarchy *)
module mxu_att_out_lane
  import mxu_att_pkg::*;
(
    input logic i_clk,
    input logic i_en,
    input fp32_t i_o,
    input fp32_t i_r,
    input logic i_nan,  // NaN row or element
    input logic i_bf16,  // format of the last stage, stable through a job
    output fp32_t o_result,  // BF16 in the low half
    output logic o_overflow
);

  /* verilator no_inline_module */

  localparam int SIG_W = 24;
  localparam int EXP_W = 8;
  localparam int PROD_W = 2 * SIG_W;
  localparam int LZC_W = 5;
  localparam int EXP_SUM_W = 11;
  localparam int SHIFT_W = 7;
  localparam int CSA_ROWS = SIG_W;
  localparam int BIAS_DOUBLE = 126;  // two biases less the product's binary point
  localparam int BF16_SIG_W = 8;
  localparam int EXP_MAX = 255;

  typedef logic [PROD_W-1:0] prod_t;

  typedef enum logic [1:0] {
    SPECIAL_NONE = 2'd0,
    SPECIAL_NAN  = 2'd1,
    SPECIAL_INF  = 2'd2,
    SPECIAL_ZERO = 2'd3
  } special_e;

  typedef struct packed {
    logic                        sign;
    special_e                    special;
    logic signed [EXP_SUM_W-1:0] exp;      // biased, for a leading one at bit PROD_W-1
  } info_t;

  // STAGE 1: PARTIAL PRODUCTS
  logic  [   EXP_W-1:0]             o_exp;
  logic  [   EXP_W-1:0]             r_exp;
  logic  [   SIG_W-1:0]             o_sig;
  logic  [   SIG_W-1:0]             r_sig;
  logic                             o_inf;
  logic                             r_inf;
  logic                             o_nan;
  logic                             r_nan;
  logic  [   LZC_W-1:0]             o_lead;
  logic  [   LZC_W-1:0]             r_lead;
  logic  [CSA_ROWS-1:0][PROD_W-1:0] rows;
  logic  [         1:0][PROD_W-1:0] pair;
  info_t                            info;

  assign o_exp  = i_o[30-:EXP_W];
  assign r_exp  = i_r[30-:EXP_W];
  assign o_sig  = {o_exp != '0, i_o[SIG_W-2:0]};
  assign r_sig  = {r_exp != '0, i_r[SIG_W-2:0]};
  assign o_inf  = o_exp == '1 && i_o[SIG_W-2:0] == '0;
  assign r_inf  = r_exp == '1 && i_r[SIG_W-2:0] == '0;
  assign o_nan  = o_exp == '1 && i_o[SIG_W-2:0] != '0;
  assign r_nan  = r_exp == '1 && i_r[SIG_W-2:0] != '0;
  assign o_lead = LZC_W'(leading_zeros({o_sig, {(LEAD_W - SIG_W) {1'b1}}}));
  assign r_lead = LZC_W'(leading_zeros({r_sig, {(LEAD_W - SIG_W) {1'b1}}}));

  always_comb begin
    for (int i = 0; i < SIG_W; i++) begin
      rows[i] = r_sig[i] ? prod_t'(o_sig) << i : '0;
    end
  end

  mxu_att_csa #(
      .ROWS (CSA_ROWS),
      .WIDTH(PROD_W)
  ) u_csa (
      .i_rows (rows),
      .o_sum  (pair[0]),
      .o_carry(pair[1])
  );

  always_comb begin
    info.sign = i_o[31] ^ i_r[31];
    info.exp = $signed(EXP_SUM_W'((o_exp == '0) ? EXP_W'(1) : o_exp)) +
        $signed(EXP_SUM_W'((r_exp == '0) ? EXP_W'(1) : r_exp)) - $signed(EXP_SUM_W'(BIAS_DOUBLE)) -
        $signed(EXP_SUM_W'(o_lead)) - $signed(EXP_SUM_W'(r_lead));
    if (i_nan || o_nan || r_nan || (o_inf && r_sig == '0) || (r_inf && o_sig == '0)) begin
      info.special = SPECIAL_NAN;
    end else if (o_inf || r_inf) begin
      info.special = SPECIAL_INF;
    end else if (o_sig == '0 || r_sig == '0) begin
      info.special = SPECIAL_ZERO;
    end else begin
      info.special = SPECIAL_NONE;
    end
  end

  logic  [        1:0][PROD_W-1:0] pair1_r;
  logic  [SHIFT_W-1:0]             lead1_r;
  info_t                           info1_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      pair1_r <= pair;
      lead1_r <= SHIFT_W'(o_lead) + SHIFT_W'(r_lead);
      info1_r <= info;
    end
  end

  // STAGE 2: PRODUCT
  prod_t product;

  assign product = pair1_r[0] + pair1_r[1];

  prod_t                   product2_r;
  logic signed [SHIFT_W:0] shift2_r;  // left if positive
  info_t                   info2_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      product2_r <= product;
      info2_r    <= info1_r;
      // A result below the normal range keeps its bits at the subnormal scale
      if (info1_r.exp > 0) begin
        shift2_r <= $signed({1'b0, lead1_r});
      end else if (info1_r.exp < -$signed(EXP_SUM_W'(PROD_W))) begin
        shift2_r <= -$signed((SHIFT_W + 1)'(PROD_W + 1));
      end else begin
        shift2_r <= $signed({1'b0, lead1_r}) - (SHIFT_W + 1)'(1) + (SHIFT_W + 1)'(info1_r.exp);
      end
    end
  end

  // STAGE 3: ALIGN
  prod_t aligned;
  logic  shifted_out;

  always_comb begin
    logic [ SHIFT_W-1:0] right;
    logic [2*PROD_W-1:0] wide;
    right = SHIFT_W'(-shift2_r);
    wide  = {product2_r, prod_t'(0)} >> right;
    if (shift2_r >= 0) begin
      aligned     = product2_r << shift2_r[SHIFT_W-1:0];
      shifted_out = 1'b0;
    end else begin
      aligned     = wide[2*PROD_W-1-:PROD_W];
      shifted_out = wide[PROD_W-1:0] != '0;
    end
  end

  prod_t aligned3_r;
  logic  sticky3_r;
  info_t info3_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      aligned3_r <= aligned;
      sticky3_r  <= shifted_out;
      info3_r    <= info2_r;
    end
  end

  // STAGE 4: ROUND, COMBINATIONAL INTO THE CALLER'S REGISTER
  // A leading one at bit PROD_W-2 takes one off the exponent, unless that leaves the
  // normal range, where the subnormal scale matches the unshifted bits.
  logic                               low;
  prod_t                              bits;
  logic signed [       EXP_SUM_W-1:0] exp;
  logic                               huge;
  logic        [     EXP_W+SIG_W-2:0] fp32_round;
  logic        [EXP_W+BF16_SIG_W-2:0] bf16_round;
  logic                               inf_out;
  fp32_t                              value;

  assign low  = !aligned3_r[PROD_W-1] && info3_r.exp > 1;
  assign bits = low ? aligned3_r << 1 : aligned3_r;
  always_comb begin
    if (low) begin
      exp = info3_r.exp - $signed(EXP_SUM_W'(1));
    end else if (aligned3_r[PROD_W-1]) begin
      exp = info3_r.exp;
    end else begin
      exp = '0;
    end
  end
  assign huge = exp >= $signed(EXP_SUM_W'(EXP_MAX));

  always_comb begin
    logic guard;
    logic sticky;
    logic up;
    guard = bits[PROD_W-1-SIG_W];
    sticky = bits[PROD_W-2-SIG_W:0] != '0 || sticky3_r;
    up = guard && (sticky || bits[PROD_W-SIG_W]);
    fp32_round = {exp[EXP_W-1:0], bits[PROD_W-2-:(SIG_W-1)]} + (EXP_W + SIG_W - 1)'(up);

    guard = bits[PROD_W-1-BF16_SIG_W];
    sticky = bits[PROD_W-2-BF16_SIG_W:0] != '0 || sticky3_r;
    up = guard && (sticky || bits[PROD_W-BF16_SIG_W]);
    bf16_round = {exp[EXP_W-1:0], bits[PROD_W-2-:(BF16_SIG_W-1)]} + (EXP_W + BF16_SIG_W - 1)'(up);
  end

  always_comb begin
    if (i_bf16) begin
      inf_out = huge || bf16_round[EXP_W+BF16_SIG_W-2-:EXP_W] == '1;
      value   = {16'b0, info3_r.sign, bf16_round};
    end else begin
      inf_out = huge || fp32_round[EXP_W+SIG_W-2-:EXP_W] == '1;
      value   = {info3_r.sign, fp32_round};
    end
  end

  always_comb begin
    o_overflow = 1'b0;
    case (info3_r.special)
      SPECIAL_NAN: begin
        o_result = i_bf16 ? FP32_W'(BF16_QNAN) : FP32_QNAN;
      end
      SPECIAL_ZERO: begin
        o_result = i_bf16 ? {16'b0, info3_r.sign, 15'b0} : {info3_r.sign, 31'b0};
      end
      SPECIAL_INF: begin
        o_result   = i_bf16 ? {16'b0, info3_r.sign, 8'hFF, 7'b0} : {info3_r.sign, 8'hFF, 23'b0};
        o_overflow = 1'b1;
      end
      default: begin
        o_overflow = inf_out;
        if (!inf_out) begin
          o_result = value;
        end else if (i_bf16) begin
          o_result = {16'b0, info3_r.sign, 8'hFF, 7'b0};
        end else begin
          o_result = {info3_r.sign, 8'hFF, 23'b0};
        end
      end
    endcase
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Stages holding data that came in through the inputs, as the datapath has no reset
  logic [1:0] filled_r;

  initial filled_r = '0;

  always @(posedge i_clk) begin
    if (i_en) begin
      filled_r <= {filled_r[0], 1'b1};
    end
  end

  a_leading_one :
  assert property (@(posedge i_clk)
      i_en && filled_r[1] && info2_r.special == SPECIAL_NONE && shift2_r >= 0 && info2_r.exp > 0
      |-> aligned[PROD_W-1] || aligned[PROD_W-2]);
`endif

endmodule
