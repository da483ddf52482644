// Score path types: decoded FP8 operands, the exact score window and the normalized scale.
package mxu_att_qk_pkg;

  import mxu_att_pkg::FP32_W;
  import mxu_att_pkg::fp32_t;
  import mxu_att_pkg::LEAD_W;
  import mxu_att_pkg::LEAD_COUNT_W;
  import mxu_att_pkg::leading_zeros;

  // Constants are shared by the score units and their testbench.
  /* verilator lint_off UNUSEDPARAM */

  // SCORE WINDOW
  // Bit 0 weighs 2^-32, the product of two E5M2 subnormal units. A sum of 128 products
  // of 57344^2 stays below 2^39, so 72 bits hold every score with its sign.
  localparam int ACC_W = 72;
  localparam int ACC_LSB_EXP = -32;
  localparam int MAG_W = ACC_W - 1;

  // DECODED FP8
  // An element is sig x 2^(shift - 16), so the product of two elements lands at bit
  // q.shift + k.shift of the window.
  localparam int FP8_SIG_W = 4;
  localparam int FP8_SHIFT_W = 5;
  localparam int PROD_W = 2 * FP8_SIG_W;
  localparam int PROD_SHIFT_W = FP8_SHIFT_W + 1;
  localparam int PAIR = 2;  // products of a cell step
  localparam logic [FP8_SHIFT_W-1:0] E4M3_SHIFT_BIAS = 5'd6;

  typedef struct packed {
    logic                   sign;
    logic [FP8_SIG_W-1:0]   sig;    // zero for NaN and infinity
    logic [FP8_SHIFT_W-1:0] shift;
  } fp8_opnd_t;

  typedef logic [ACC_W-1:0] acc_t;

  // FP32
  localparam int FP32_SIG_W = 24;  // with the hidden bit
  localparam int FP32_FRAC_W = 23;
  localparam int FP32_EXP_W = 8;
  localparam int FP32_BIAS = 127;
  localparam int EXP_W = 10;  // signed exponents inside the score lane

  typedef struct packed {
    logic                    zero;
    logic                    sign;
    logic signed [EXP_W-1:0] exp;   // unbiased, of the leading significand bit
    logic [FP32_SIG_W-1:0]   sig;   // leading bit set unless zero
  } scale_t;

  /* verilator lint_on UNUSEDPARAM */

  // FP8 CLASSIFICATION
  // The sign plays no part in the class.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic fp8_nonfinite(logic [7:0] x, logic e5m2);
    if (e5m2) begin
      return x[6:2] == 5'h1F;
    end
    return x[6:0] == 7'h7F;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic fp8_opnd_t fp8_decode(logic [7:0] x, logic e5m2);
    fp8_opnd_t opnd;
    logic [4:0] exp_field;
    logic [4:0] exp_eff;

    opnd.sign = x[7];
    if (e5m2) begin
      exp_field = x[6:2];
      exp_eff = (exp_field == '0) ? 5'd1 : exp_field;
      opnd.sig = {1'b0, exp_field != '0, x[1:0]};
      opnd.shift = exp_eff - 5'd1;
    end else begin
      exp_field = {1'b0, x[6:3]};
      exp_eff = (exp_field == '0) ? 5'd1 : exp_field;
      opnd.sig = {exp_field != '0, x[2:0]};
      opnd.shift = exp_eff + E4M3_SHIFT_BIAS;
    end
    if (fp8_nonfinite(x, e5m2)) begin
      opnd.sig = '0;
    end
    return opnd;
  endfunction

  // SCALE
  // Subnormal scales are normalized here, so the lane multiply always sees a leading one.
  function automatic scale_t scale_normalize(fp32_t x);
    scale_t                    scale;
    logic   [  FP32_EXP_W-1:0] exp_field;
    logic   [ FP32_FRAC_W-1:0] frac;
    logic   [LEAD_COUNT_W-1:0] lz;
    logic   [      LEAD_W-1:0] padded;
    logic   [  FP32_SIG_W-1:0] shifted;

    exp_field = x[FP32_W-2-:FP32_EXP_W];
    frac = x[FP32_FRAC_W-1:0];
    padded = {frac, {(LEAD_W - FP32_FRAC_W) {1'b1}}};
    lz = leading_zeros(padded);
    shifted = {frac, 1'b0} << lz;
    scale.sign = x[FP32_W-1];
    scale.zero = exp_field == '0 && frac == '0;
    if (exp_field == '0) begin
      scale.sig = shifted;
      scale.exp = EXP_W'(1 - FP32_BIAS - 1) - EXP_W'(lz);
    end else begin
      scale.sig = {1'b1, frac};
      scale.exp = EXP_W'(exp_field) - EXP_W'(FP32_BIAS);
    end
    return scale;
  endfunction

endpackage
