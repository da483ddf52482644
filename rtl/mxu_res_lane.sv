// Result lane: adds C to one carry-save pair, then normalizes and rounds FP32.
(* keep_hierarchy *)
module mxu_res_lane
  import mxu_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_valid,
    input  fmt_e                 i_fmt,
    input  pe_out_t              i_pe,
    input  logic    [WORD_W-1:0] i_c,
    output logic                 o_valid,
    output logic    [WORD_W-1:0] o_result,
    output fflags_t              o_fflags
);

  // Simulation builds one lane model and instantiates it, which keeps compile time low
  /* verilator no_inline_module */

  // FRAME
  // Frame bit 0 is half a unit of 2^-(L+27), where L is 18 (E4M3) or 32 (E5M2), and
  // collects every C bit below it as sticky. The window sum sits at bits 28..103.
  localparam int FRAME_W = 125;
  localparam int WIN_POS = 28;
  localparam int SIG_W = 24;
  localparam int SHIFT_W = FRAME_W + SIG_W;  // C placed before the sticky fold
  localparam int SH_W = 7;
  localparam int EXP_W = 8;
  localparam int KEEP_W = SIG_W + 2;  // significand, guard and round
  localparam int LOW_W = FRAME_W - 1 - KEEP_W;  // below the kept bits
  localparam int LZC_W = 128;
  localparam int HIGH_W = FRAME_W - WIN_POS;  // frame bits that take the window sum
  localparam int TOP_W = 6;  // window bits that hold only sign when the sum is in range

  // C placement and dominance, against the biased FP32 exponent of C
  localparam logic [EXP_W:0] C_SHIFT_E4M3 = 9'd80;
  localparam logic [EXP_W:0] C_SHIFT_E5M2 = 9'd66;
  localparam logic [EXP_W:0] C_DOM_E4M3 = 9'd146;
  localparam logic [EXP_W:0] C_DOM_E5M2 = 9'd130;
  // FP32 exponent of frame bit 0
  localparam logic [EXP_W-1:0] EXP_BASE_E4M3 = 8'd81;
  localparam logic [EXP_W-1:0] EXP_BASE_E5M2 = 8'd67;

  typedef enum logic [1:0] {
    SPECIAL_NONE = 2'd0,
    SPECIAL_NAN  = 2'd1,
    SPECIAL_INF  = 2'd2
  } special_e;

  // Pass-through data and classification, carried unchanged from stage 1 to 3
  typedef struct packed {
    logic              fp;
    logic              e5m2;
    logic [WORD_W-1:0] c;
    logic              c_zero;
    logic              window_zero;
    logic              dominate;
    special_e          special;
    logic              inf_sign;
    logic              invalid;
    logic              zero_sign;
  } info_t;

  function automatic logic [SH_W-1:0] leading_zeros(input logic [LZC_W-1:0] value);
    logic [LZC_W-1:0]           zero_lvl;
    logic [LZC_W-1:0][SH_W-1:0] count_lvl;
    logic [LZC_W-1:0]           zero_nxt;
    logic [LZC_W-1:0][SH_W-1:0] count_nxt;
    zero_nxt  = '0;
    count_nxt = '0;
    // node k of a level covers bits from the top down
    for (int k = 0; k < LZC_W; k++) begin
      zero_lvl[k]  = !value[LZC_W-1-k];
      count_lvl[k] = '0;
    end
    for (int lvl = 0; lvl < SH_W; lvl++) begin
      for (int k = 0; k < (LZC_W >> (lvl + 1)); k++) begin
        zero_nxt[k]  = zero_lvl[2*k] && zero_lvl[2*k+1];
        count_nxt[k] = zero_lvl[2*k] ? (count_lvl[2*k+1] | SH_W'(1 << lvl)) : count_lvl[2*k];
      end
      zero_lvl  = zero_nxt;
      count_lvl = count_nxt;
    end
    return count_lvl[0];
  endfunction

  // Kogge-Stone carry-propagate add, because a ripple chain over the frame misses the cycle
  function automatic logic [HIGH_W-1:0] prefix_add(input logic [HIGH_W-1:0] a,
                                                   input logic [HIGH_W-1:0] b);
    logic [HIGH_W-1:0] gen_lvl;
    logic [HIGH_W-1:0] prop_lvl;
    gen_lvl  = a & b;
    prop_lvl = a ^ b;
    for (int span = 1; span < HIGH_W; span *= 2) begin
      gen_lvl  = gen_lvl | (prop_lvl & (gen_lvl << span));
      prop_lvl = prop_lvl & ((prop_lvl << span) | ({HIGH_W{1'b1}} >> (HIGH_W - span)));
    end
    return a ^ b ^ (gen_lvl << 1);
  endfunction

  // Increment with every carry formed by its own AND tree
  function automatic logic [SIG_W:0] prefix_increment(input logic [SIG_W-1:0] value,
                                                      input logic carry_in);
    logic [SIG_W:0] result;
    for (int i = 0; i <= SIG_W; i++) begin
      logic carry;
      carry = carry_in && &(value | ~SIG_W'((1 << i) - 1));
      result[i] = (i < SIG_W ? value[i%SIG_W] : 1'b0) ^ carry;
    end
    return result;
  endfunction

  // STAGE 1: C DECODE, ALIGNMENT AND 3:2 COMPRESSION
  logic                      fp;
  logic                      e5m2;
  logic                      c_sign;
  logic        [  EXP_W-1:0] c_exp;
  logic        [  SIG_W-2:0] c_frac;
  logic                      c_zero;
  logic                      c_inf;
  logic                      c_nan;
  logic                      c_snan;
  logic        [  SIG_W-1:0] c_sig;
  logic        [  EXP_W-1:0] c_exp_eff;
  logic        [    EXP_W:0] c_shift_raw;
  logic        [   SH_W-1:0] c_shift;
  logic        [    EXP_W:0] dom_limit;
  logic signed [    SIG_W:0] c_signed;
  logic        [SHIFT_W-1:0] c_placed;
  logic        [FRAME_W-1:0] c_frame;
  logic        [  WIN_W-1:0] pe_sum;
  logic        [  WIN_W-1:0] pe_carry;
  logic                      wrap;
  logic        [ HIGH_W-1:0] sum_ext;
  logic        [ HIGH_W-1:0] carry_ext;
  logic        [ HIGH_W-1:0] third;
  logic        [ HIGH_W-1:0] csa_sum;
  logic        [ HIGH_W-1:0] csa_carry;
  logic        [WIN_POS-1:0] frame_low;
  logic                      opposite_inf;
  info_t                     info;

  assign fp = i_fmt inside {FMT_E4M3, FMT_E5M2};
  assign e5m2 = i_fmt == FMT_E5M2;

  assign c_sign = i_c[WORD_W-1];
  assign c_exp = i_c[WORD_W-2-:EXP_W];
  assign c_frac = i_c[SIG_W-2:0];
  assign c_zero = c_exp == '0 && c_frac == '0;
  assign c_inf = c_exp == '1 && c_frac == '0;
  assign c_nan = c_exp == '1 && c_frac != '0;
  assign c_snan = c_nan && !c_frac[SIG_W-2];
  assign c_sig = {c_exp != '0, c_frac};
  assign c_exp_eff = (c_exp == '0) ? EXP_W'(1) : c_exp;

  // C shift into the frame, clamped. Shifts past the top only occur when C dominates.
  assign c_shift_raw = {1'b0, c_exp_eff} - (e5m2 ? C_SHIFT_E5M2 : C_SHIFT_E4M3);
  always_comb begin
    if ({1'b0, c_exp_eff} < (e5m2 ? C_SHIFT_E5M2 : C_SHIFT_E4M3)) begin
      c_shift = '0;
    end else if (c_shift_raw > (EXP_W + 1)'(FRAME_W - 1)) begin
      c_shift = SH_W'(FRAME_W - 1);
    end else begin
      c_shift = c_shift_raw[SH_W-1:0];
    end
  end

  // The sum of 64 products stays below 2^(max_exp - 6) for E4M3 and 2^(max_exp - 22)
  // for E5M2, so from this exponent up it is below a quarter ulp of C.
  assign dom_limit = {3'b0, i_pe.side.max_exp} + (e5m2 ? C_DOM_E5M2 : C_DOM_E4M3);

  assign c_signed = c_sign ? -$signed({1'b0, c_sig}) : $signed({1'b0, c_sig});
  assign c_placed = SHIFT_W'($signed(c_signed)) << c_shift;
  assign c_frame = fp ? {c_placed[SHIFT_W-1:SIG_W+1], |c_placed[SIG_W:0]} : '0;

  assign pe_sum = i_pe.sum;
  assign pe_carry = i_pe.carry;

  // The window sum is below 2^70 in magnitude, so the pair wraps past 2^76 only when
  // both top fields are 011111 or both are 100000. Flipping the sign extension of the
  // carry in that case puts the exact sum into the frame without resolving it first.
  assign wrap = pe_sum[WIN_W-1-:TOP_W] == pe_carry[WIN_W-1-:TOP_W]
      && (pe_sum[WIN_W-1-:TOP_W] == {1'b0, {(TOP_W - 1) {1'b1}}}
      || pe_sum[WIN_W-1-:TOP_W] == {1'b1, {(TOP_W - 1) {1'b0}}});
  assign sum_ext = {{(HIGH_W - WIN_W) {pe_sum[WIN_W-1]}}, pe_sum};
  assign carry_ext = {{(HIGH_W - WIN_W) {pe_carry[WIN_W-1] ^ (fp && wrap)}}, pe_carry};

  // INT adds C at the window LSB, FP adds the aligned C across the frame
  assign third = fp ? c_frame[FRAME_W-1:WIN_POS] : HIGH_W'(i_c);
  assign frame_low = c_frame[WIN_POS-1:0];
  assign csa_sum = sum_ext ^ carry_ext ^ third;
  assign csa_carry = {
    (sum_ext[HIGH_W-2:0] & carry_ext[HIGH_W-2:0])
        | (sum_ext[HIGH_W-2:0] & third[HIGH_W-2:0])
        | (carry_ext[HIGH_W-2:0] & third[HIGH_W-2:0]),
    1'b0
  };

  // Special values
  assign opposite_inf = (i_pe.side.pos_inf && i_pe.side.neg_inf)
      || (i_pe.side.pos_inf && c_inf && c_sign)
      || (i_pe.side.neg_inf && c_inf && !c_sign);

  always_comb begin
    info.fp = fp;
    info.e5m2 = e5m2;
    info.c = i_c;
    info.c_zero = c_zero;
    info.window_zero = (pe_sum ^ pe_carry) == {pe_sum[WIN_W-2:0] | pe_carry[WIN_W-2:0], 1'b0};
    info.dominate = {1'b0, c_exp_eff} >= dom_limit;
    info.inf_sign = i_pe.side.neg_inf || (c_inf && c_sign);
    info.invalid = i_pe.side.invalid || opposite_inf || c_snan;
    info.zero_sign = i_pe.side.all_neg_zero && c_zero && c_sign;
    if (i_pe.side.nan_in || i_pe.side.invalid || opposite_inf || c_nan) begin
      info.special = SPECIAL_NAN;
    end else if (i_pe.side.pos_inf || i_pe.side.neg_inf || c_inf) begin
      info.special = SPECIAL_INF;
    end else begin
      info.special = SPECIAL_NONE;
    end
  end

  logic                valid1_r;
  info_t               info1_r;
  logic  [ HIGH_W-1:0] csa_sum1_r;
  logic  [ HIGH_W-1:0] csa_carry1_r;
  logic  [WIN_POS-1:0] frame_low1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r <= 1'b0;
    end else begin
      valid1_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      info1_r      <= info;
      csa_sum1_r   <= csa_sum;
      csa_carry1_r <= csa_carry;
      frame_low1_r <= frame_low;
    end
  end

  // STAGE 2: FRAME ADD AND LEADING-DIGIT ANTICIPATION
  logic [FRAME_W-1:0] addend_s;
  logic [FRAME_W-1:0] addend_c;
  logic [FRAME_W-1:0] frame;
  logic [FRAME_W-1:0] prop;
  logic [FRAME_W-1:0] gen;
  logic [FRAME_W-1:0] kill;
  logic [FRAME_W-1:0] indicator;
  logic [   SH_W-1:0] norm_shift;
  logic               frame_zero;
  logic [  EXP_W-1:0] exp_norm;

  assign addend_s = {csa_sum1_r, frame_low1_r};
  assign addend_c = {csa_carry1_r, WIN_POS'(0)};
  assign frame = {prefix_add(csa_sum1_r, csa_carry1_r), frame_low1_r};

  // The indicator marks the first bit that differs from the sign, or the bit above it,
  // so the shifted result has its leading digit at bit FRAME_W-1 or FRAME_W-2.
  assign prop = addend_s ^ addend_c;
  assign gen = addend_s & addend_c;
  assign kill = ~(addend_s | addend_c);
  always_comb begin
    for (int i = 0; i < FRAME_W; i++) begin
      logic prop_above;
      prop_above = (i == FRAME_W - 1) ? prop[i] : prop[i+1];
      if (i == 0) begin
        indicator[i] = (prop_above && kill[i]) || (!prop_above && gen[i]);
      end else begin
        indicator[i] = (prop_above && ((gen[i] && !kill[i-1]) || (kill[i] && !gen[i-1])))
            || (!prop_above && ((kill[i] && !kill[i-1]) || (gen[i] && !gen[i-1])));
      end
    end
  end
  assign norm_shift = leading_zeros({indicator, {(LZC_W - FRAME_W) {1'b1}}});

  // Exponent of a leading digit at bit FRAME_W-2, before the one-bit adjustments
  assign exp_norm = (info1_r.e5m2 ? EXP_BASE_E5M2 : EXP_BASE_E4M3) + EXP_W'(FRAME_W - 2)
      - EXP_W'(norm_shift);

  // Zero check that does not wait for the carries
  assign frame_zero = prop == {~kill[FRAME_W-2:0], 1'b0};

  logic                valid2_r;
  // The format is used up in stage 2, synthesis drops its stage 3 copy
  /* verilator lint_off UNUSEDSIGNAL */
  info_t               info2_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [FRAME_W-1:0] frame2_r;
  logic  [   SH_W-1:0] norm_shift2_r;
  logic  [  EXP_W-1:0] exp_norm2_r;
  logic  [  EXP_W-1:0] exp_up1_2_r;
  logic  [  EXP_W-1:0] exp_up2_2_r;
  logic                frame_zero2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid2_r <= 1'b0;
    end else begin
      valid2_r <= valid1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid1_r) begin
      info2_r       <= info1_r;
      frame2_r      <= frame;
      norm_shift2_r <= norm_shift;
      exp_norm2_r   <= exp_norm;
      exp_up1_2_r   <= exp_norm + EXP_W'(1);
      exp_up2_2_r   <= exp_norm + EXP_W'(2);
      frame_zero2_r <= frame_zero;
    end
  end

  // STAGE 3: NORMALIZE AND ROUND
  logic               neg;
  logic [FRAME_W-1:0] shifted;
  logic [FRAME_W-1:0] magnitude;
  logic               top;
  logic [ KEEP_W-1:0] keep;
  logic               sticky;
  logic               negate_carry;
  logic               increment;
  logic [    SIG_W:0] sig_round;
  logic [  EXP_W-1:0] exp_round;
  logic [ WORD_W-1:0] fp_result;
  logic               inexact;

  // Negative frames are shifted before inverting, so the +1 of the negation lands at
  // bit 0 and only reaches the kept bits when every lower bit is zero.
  assign neg = frame2_r[FRAME_W-1];
  assign shifted = frame2_r << norm_shift2_r;
  assign magnitude = shifted ^ {FRAME_W{neg}};
  assign top = magnitude[FRAME_W-1];
  assign keep = top ? magnitude[FRAME_W-1-:KEEP_W] : magnitude[FRAME_W-2-:KEEP_W];
  assign sticky = top ? |shifted[LOW_W:0] : |shifted[LOW_W-1:0];
  assign negate_carry = neg && !sticky;

  // Negation carry and round-up merged into one increment of the significand. With the
  // carry, guard and round are keep[1:0] + 1 and the sticky bit is zero.
  always_comb begin
    if (negate_carry) begin
      increment = keep[1] || (keep[0] && keep[2]);
      inexact   = keep[1:0] != 2'b11;
    end else begin
      increment = keep[1] && (keep[0] || sticky || keep[2]);
      inexact   = keep[1] || keep[0] || sticky;
    end
  end
  assign sig_round = prefix_increment(keep[KEEP_W-1-:SIG_W], increment);

  // The smallest nonzero frame is 2^-60 and the largest below 2^64, so the rounded
  // result is always normal and never overflows.
  always_comb begin
    case ({
      top, sig_round[SIG_W]
    })
      2'b00:   exp_round = exp_norm2_r;
      2'b11:   exp_round = exp_up2_2_r;
      default: exp_round = exp_up1_2_r;
    endcase
  end
  assign fp_result = {neg, exp_round, sig_round[SIG_W-2:0]};

  // Result select
  always_comb begin
    o_result = '0;
    o_fflags = '0;
    if (!info2_r.fp) begin
      o_result = frame2_r[WIN_POS+:WORD_W];
    end else if (info2_r.special == SPECIAL_NAN) begin
      o_result = FP32_QNAN;
      o_fflags.invalid = info2_r.invalid;
    end else if (info2_r.special == SPECIAL_INF) begin
      o_result = {info2_r.inf_sign, {EXP_W{1'b1}}, {(SIG_W - 1) {1'b0}}};
    end else if (info2_r.window_zero) begin
      o_result = info2_r.c_zero ? {info2_r.zero_sign, {(WORD_W - 1) {1'b0}}} : info2_r.c;
    end else if (info2_r.dominate) begin
      o_result = info2_r.c;
      o_fflags.inexact = 1'b1;
    end else if (frame_zero2_r) begin
      o_result = '0;
    end else begin
      o_result = fp_result;
      o_fflags.inexact = inexact;
    end
  end

  assign o_valid = valid2_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic frame_used;
  assign frame_used = valid2_r && info2_r.fp && info2_r.special == SPECIAL_NONE
      && !info2_r.window_zero && !info2_r.dominate && !frame_zero2_r;

  a_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      frame_used |-> magnitude[FRAME_W-1] || magnitude[FRAME_W-2]);

  a_no_exponent_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      frame_used |-> exp_round != '1 && exp_round != '0);

  a_frame_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid2_r |-> frame_zero2_r == (frame2_r == '0));
`endif

endmodule
