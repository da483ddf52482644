// PV lane: 16 weighted FP8 values and the rescaled old output, rounded once to FP32.
(* keep_hierarchy *)
module mxu_att_pv_lane
  import mxu_att_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_scan_en,
    input  logic                                    i_gate_en,
    input  logic                                    i_flush,
    input  logic                                    i_valid,
    input  logic                                    i_e5m2,
    input  logic                                    i_first,
    input  token_mask_t                             i_mask,
    input  logic        [BLOCK_TOKENS-1:0][P_W-1:0] i_p,
    input  logic        [BLOCK_TOKENS-1:0][    7:0] i_v,
    input  logic        [   RESCALE_W-1:0]          i_rescale,
    input  fp32_t                                   i_o_old,
    output logic                                    o_valid,
    output fp32_t                                   o_result,
    output logic                                    o_bad
);

  /* verilator no_inline_module */

  // SIZES
  localparam int SIG_W = 4;  // FP8 significand with its hidden bit
  localparam int SHIFT_W = 5;
  localparam int PROD_W = P_W + SIG_W;
  localparam int E4M3_OFFSET = 7;  // E4M3 units are 2^7 window units
  localparam int WIN_W = 54;  // signed window, LSB 2^-32
  localparam int CSA_ROWS = BLOCK_TOKENS + 1;  // products and the negation count
  localparam int NEG_W = $clog2(BLOCK_TOKENS + 1);
  localparam int FP_SIG_W = 24;
  localparam int FP_EXP_W = 8;

  // Frame bit 0 is a sticky bit for the old output bits below frame bit 1, which weighs
  // 2^-59. The window sum starts at frame bit WIN_POS.
  localparam int FRAME_W = 107;
  localparam int MAG_W = FRAME_W - 1;
  localparam int WIN_POS = 28;
  localparam int PLACE_W = FRAME_W + FP_SIG_W - 1;
  localparam int PLACE_MAX = 105;  // largest placement of O_old below dominance
  localparam int PLACE_OFFSET = 67;  // placement = biased exponent - rescale - 67
  localparam int POS_W = 18;
  localparam int LZC_W = 7;
  localparam int EXP_TOP = 172;  // biased exponent of magnitude bit MAG_W-1
  localparam int DENORM_W = 2 * FP_SIG_W + 2;
  localparam int DENORM_MAX = FP_SIG_W + 2;

  typedef logic [WIN_W-1:0] win_t;
  typedef logic [FRAME_W-1:0] frame_t;

  // Kogge-Stone sum, because a ripple carry across the frame misses the cycle
  function automatic frame_t frame_add(input frame_t a, input frame_t b, input logic carry_in);
    frame_t gen;
    frame_t prop;
    frame_t half;
    half = a ^ b;
    gen  = (a & b) | {{(FRAME_W - 1) {1'b0}}, half[0] & carry_in};
    prop = half;
    for (int span = 1; span < FRAME_W; span *= 2) begin
      gen  = gen | (prop & (gen << span));
      prop = prop & (prop << span);
    end
    return half ^ {gen[FRAME_W-2:0], carry_in};
  endfunction

  function automatic win_t window_add(input win_t a, input win_t b);
    win_t gen;
    win_t prop;
    win_t half;
    half = a ^ b;
    gen  = a & b;
    prop = half;
    for (int span = 1; span < WIN_W; span *= 2) begin
      gen  = gen | (prop & (gen << span));
      prop = prop & (prop << span);
    end
    return half ^ {gen[WIN_W-2:0], 1'b0};
  endfunction

  // CLOCK GATE
  logic [7:1] valid_r;
  logic       gate_open;
  logic       gclk;

  assign gate_open = !i_gate_en || i_valid || |valid_r[6:1];

  mxu_clkgate u_gate (
      .i_clk    (i_clk),
      .i_en     (gate_open),
      .i_test_en(i_scan_en),
      .o_gclk   (gclk)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[6:1], i_valid};
    end
  end

  // STAGE 1: DECODE AND PRODUCTS
  logic [BLOCK_TOKENS-1:0][ PROD_W-1:0] prod;
  logic [BLOCK_TOKENS-1:0][SHIFT_W-1:0] align;
  logic [BLOCK_TOKENS-1:0]              neg;
  logic [BLOCK_TOKENS-1:0]              bad;

  always_comb begin
    for (int j = 0; j < BLOCK_TOKENS; j++) begin
      logic [SIG_W-1:0] sig;
      logic [SHIFT_W-1:0] exp_field;
      logic live;
      logic [PROD_W-1:0] pp0;
      logic [PROD_W-1:0] pp1;
      logic [PROD_W-1:0] pp2;
      logic [PROD_W-1:0] pp3;
      logic [PROD_W-1:0] sum_a;
      logic [PROD_W-1:0] carry_a;
      logic [PROD_W-1:0] sum_b;
      logic [PROD_W-1:0] carry_b;
      if (i_e5m2) begin
        exp_field = i_v[j][6:2];
        sig = {1'b0, exp_field != '0, i_v[j][1:0]};
        bad[j] = exp_field == '1;
        align[j] = (exp_field == '0) ? '0 : exp_field - SHIFT_W'(1);
      end else begin
        exp_field = {1'b0, i_v[j][6:3]};
        sig = {exp_field != '0, i_v[j][2:0]};
        bad[j] = i_v[j][6:0] == '1;
        align[j] = ((exp_field == '0) ? '0 : exp_field - SHIFT_W'(1)) + SHIFT_W'(E4M3_OFFSET);
      end
      live = i_mask[j] && !bad[j];
      neg[j] = live && i_v[j][7];

      // four partial products, two 3:2 steps and one add
      pp0 = sig[0] ? PROD_W'(i_p[j]) : '0;
      pp1 = sig[1] ? PROD_W'(i_p[j]) << 1 : '0;
      pp2 = sig[2] ? PROD_W'(i_p[j]) << 2 : '0;
      pp3 = sig[3] ? PROD_W'(i_p[j]) << 3 : '0;
      sum_a = pp0 ^ pp1 ^ pp2;
      carry_a = ((pp0 & pp1) | (pp0 & pp2) | (pp1 & pp2)) << 1;
      sum_b = sum_a ^ carry_a ^ pp3;
      carry_b = ((sum_a & carry_a) | (sum_a & pp3) | (carry_a & pp3)) << 1;
      prod[j] = live ? sum_b + carry_b : '0;
    end
  end

  logic  [BLOCK_TOKENS-1:0][ PROD_W-1:0] prod1_r;
  logic  [BLOCK_TOKENS-1:0][SHIFT_W-1:0] align1_r;
  logic  [BLOCK_TOKENS-1:0]              neg1_r;
  logic                                  bad1_r;
  fp32_t                                 o_old1_r;
  logic                                  first1_r;
  logic  [   RESCALE_W-1:0]              rescale1_r;

  always_ff @(posedge gclk) begin
    prod1_r    <= prod;
    align1_r   <= align;
    neg1_r     <= neg;
    bad1_r     <= |(bad & i_mask);
    o_old1_r   <= i_o_old;
    first1_r   <= i_first;
    rescale1_r <= i_rescale;
  end

  // STAGE 2: WINDOW TREE AND OLD OUTPUT PLACEMENT
  logic [CSA_ROWS-1:0][WIN_W-1:0] rows;
  logic [1:0][WIN_W-1:0] pair;
  logic [NEG_W-1:0] neg_count;

  always_comb begin
    neg_count = '0;
    for (int j = 0; j < BLOCK_TOKENS; j++) begin
      win_t placed;
      placed  = win_t'(prod1_r[j]) << align1_r[j];
      rows[j] = placed ^ {WIN_W{neg1_r[j]}};
      neg_count += NEG_W'(neg1_r[j]);
    end
    // the +1 of every negated product
    rows[BLOCK_TOKENS] = win_t'(neg_count);
  end

  mxu_att_csa #(
      .ROWS (CSA_ROWS),
      .WIDTH(WIN_W)
  ) u_csa (
      .i_rows (rows),
      .o_sum  (pair[0]),
      .o_carry(pair[1])
  );

  // Old output, zero on a first block
  // The whole word is cleared, because the accumulator word is unwritten there, and its
  // exponent would still steer the placement and leave the result unknown at gate level.
  fp32_t                      old_word;
  logic                       a_sign;
  logic        [FP_EXP_W-1:0] a_exp;
  logic        [FP_SIG_W-1:0] a_sig;
  logic        [   POS_W-1:0] a_exp_eff;
  logic signed [   POS_W-1:0] place;
  logic        [   LZC_W-1:0] place_shift;
  logic                       dominate;
  logic        [ PLACE_W-1:0] a_placed;
  frame_t                     a_frame;

  assign old_word = first1_r ? '0 : o_old1_r;
  assign a_sign = old_word[31];
  assign a_exp = old_word[30-:FP_EXP_W];
  assign a_sig = {a_exp != '0, old_word[FP_SIG_W-2:0]};
  assign a_exp_eff = POS_W'((a_exp == '0) ? FP_EXP_W'(1) : a_exp);

  // Placement of the old significand LSB in the frame, plus 23
  assign place = $signed(a_exp_eff) - $signed(POS_W'(PLACE_OFFSET)) - $signed(POS_W'(rescale1_r));
  assign dominate = place > $signed(POS_W'(PLACE_MAX));
  always_comb begin
    if (place < 0) begin
      place_shift = '0;
    end else if (dominate) begin
      place_shift = LZC_W'(PLACE_MAX);
    end else begin
      place_shift = place[LZC_W-1:0];
    end
  end
  assign a_placed = PLACE_W'(a_sig) << place_shift;
  assign a_frame  = {a_placed[PLACE_W-1:FP_SIG_W], |a_placed[FP_SIG_W-1:0]};

  // Old output alone, rounded once, for a zero window sum or a dominant old output
  logic signed [   POS_W-1:0] a_rescaled;
  logic                       direct;
  logic        [   LZC_W-1:0] denorm_shift;
  logic        [DENORM_W-1:0] denorm;

  assign a_rescaled = $signed(a_exp_eff) - $signed(POS_W'(rescale1_r));
  assign direct = a_exp != '0 && a_rescaled > 0;
  always_comb begin
    logic signed [POS_W-1:0] amount;
    amount = $signed(POS_W'(1)) - a_rescaled;
    if (amount > $signed(POS_W'(DENORM_MAX))) begin
      denorm_shift = LZC_W'(DENORM_MAX);
    end else if (amount < 0) begin
      denorm_shift = '0;
    end else begin
      denorm_shift = amount[LZC_W-1:0];
    end
  end
  assign denorm = {a_sig, {(DENORM_W - FP_SIG_W) {1'b0}}} >> denorm_shift;

  logic   [         1:0][WIN_W-1:0] pair2_r;
  frame_t                           a_frame2_r;
  logic                             a_neg2_r;
  logic                             dominate2_r;
  logic                             a_zero2_r;
  logic                             a_sign2_r;
  logic                             direct2_r;
  logic   [FP_EXP_W-1:0]            direct_exp2_r;
  logic   [FP_SIG_W-2:0]            a_frac2_r;
  logic   [FP_SIG_W-2:0]            denorm_field2_r;
  logic                             denorm_guard2_r;
  logic                             denorm_sticky2_r;
  logic                             bad2_r;

  always_ff @(posedge gclk) begin
    pair2_r          <= pair;
    a_frame2_r       <= a_frame;
    a_neg2_r         <= a_sign && a_sig != '0;
    dominate2_r      <= dominate && a_sig != '0;
    a_zero2_r        <= a_sig == '0;
    a_sign2_r        <= a_sign;
    direct2_r        <= direct;
    direct_exp2_r    <= a_rescaled[FP_EXP_W-1:0];
    a_frac2_r        <= a_sig[FP_SIG_W-2:0];
    denorm_field2_r  <= denorm[DENORM_W-2-:(FP_SIG_W-1)];
    denorm_guard2_r  <= denorm[DENORM_W-FP_SIG_W-1];
    denorm_sticky2_r <= |denorm[DENORM_W-FP_SIG_W-2:0];
    bad2_r           <= bad1_r;
  end

  // STAGE 3: WINDOW SUM AND OLD OUTPUT ROUNDING
  win_t  window;
  fp32_t a_round;

  assign window = window_add(pair2_r[0], pair2_r[1]);

  always_comb begin
    logic up;
    up = denorm_guard2_r && (denorm_sticky2_r || denorm_field2_r[0]);
    if (a_zero2_r) begin
      a_round = '0;
    end else if (direct2_r) begin
      a_round = {a_sign2_r, direct_exp2_r, a_frac2_r};
    end else begin
      a_round = {a_sign2_r, {FP_EXP_W'(0), denorm_field2_r} + (FP32_W - 1)'(up)};
    end
  end

  win_t   window3_r;
  frame_t a_frame3_r;
  logic   a_neg3_r;
  logic   dominate3_r;
  fp32_t  a_round3_r;
  logic   bad3_r;

  always_ff @(posedge gclk) begin
    window3_r   <= window;
    a_frame3_r  <= a_frame2_r;
    a_neg3_r    <= a_neg2_r;
    dominate3_r <= dominate2_r;
    a_round3_r  <= a_round;
    bad3_r      <= bad2_r;
  end

  // STAGE 4: FRAME SUM
  frame_t frame;
  frame_t window_frame;

  assign window_frame = {
    {(FRAME_W - WIN_POS - WIN_W) {window3_r[WIN_W-1]}}, window3_r, {WIN_POS{1'b0}}
  };
  assign frame = frame_add(a_frame3_r ^ {FRAME_W{a_neg3_r}}, window_frame, a_neg3_r);

  frame_t frame4_r;
  logic   window_zero4_r;
  logic   dominate4_r;
  fp32_t  a_round4_r;
  logic   bad4_r;

  always_ff @(posedge gclk) begin
    frame4_r       <= frame;
    window_zero4_r <= window3_r == '0;
    dominate4_r    <= dominate3_r;
    a_round4_r     <= a_round3_r;
    bad4_r         <= bad3_r;
  end

  // STAGE 5: MAGNITUDE
  logic             sign;
  logic [MAG_W-1:0] magnitude;

  assign sign = frame4_r[FRAME_W-1];
  assign magnitude = (frame4_r[MAG_W-1:0] ^ {MAG_W{sign}}) + MAG_W'(sign);

  logic  [MAG_W-1:0] magnitude5_r;
  logic              sign5_r;
  logic              frame_zero5_r;
  logic              window_zero5_r;
  logic              dominate5_r;
  fp32_t             a_round5_r;
  logic              bad5_r;

  always_ff @(posedge gclk) begin
    magnitude5_r   <= magnitude;
    sign5_r        <= sign;
    frame_zero5_r  <= frame4_r == '0;
    window_zero5_r <= window_zero4_r;
    dominate5_r    <= dominate4_r;
    a_round5_r     <= a_round4_r;
    bad5_r         <= bad4_r;
  end

  // STAGE 6: NORMALIZE
  logic [LZC_W-1:0] lead;
  logic [MAG_W-1:0] normal;

  assign lead   = leading_zeros({magnitude5_r, {(LEAD_W - MAG_W) {1'b1}}});
  assign normal = magnitude5_r << lead;

  logic  [FP_SIG_W-1:0] sig6_r;
  logic                 guard6_r;
  logic                 sticky6_r;
  logic  [FP_EXP_W-1:0] exp6_r;
  logic                 sign6_r;
  logic                 frame_zero6_r;
  logic                 window_zero6_r;
  logic                 dominate6_r;
  fp32_t                a_round6_r;
  logic                 bad6_r;

  always_ff @(posedge gclk) begin
    sig6_r         <= normal[MAG_W-1-:FP_SIG_W];
    guard6_r       <= normal[MAG_W-1-FP_SIG_W];
    sticky6_r      <= |normal[MAG_W-2-FP_SIG_W:0];
    exp6_r         <= FP_EXP_W'(EXP_TOP) - FP_EXP_W'(lead);
    sign6_r        <= sign5_r;
    frame_zero6_r  <= frame_zero5_r;
    window_zero6_r <= window_zero5_r;
    dominate6_r    <= dominate5_r;
    a_round6_r     <= a_round5_r;
    bad6_r         <= bad5_r;
  end

  // STAGE 7: ROUND AND SELECT
  logic               up;
  logic  [FP_SIG_W:0] sig_round;
  fp32_t              result;

  assign up = guard6_r && (sticky6_r || sig6_r[0]);
  assign sig_round = {1'b0, sig6_r} + (FP_SIG_W + 1)'(up);

  always_comb begin
    if (window_zero6_r || dominate6_r) begin
      result = a_round6_r;
    end else if (frame_zero6_r) begin
      result = '0;
    end else if (sig_round[FP_SIG_W]) begin
      result = {sign6_r, exp6_r + FP_EXP_W'(1), {(FP_SIG_W - 1) {1'b0}}};
    end else begin
      result = {sign6_r, exp6_r, sig_round[FP_SIG_W-2:0]};
    end
  end

  fp32_t result7_r;
  logic  bad7_r;

  always_ff @(posedge gclk) begin
    result7_r <= result;
    bad7_r    <= bad6_r;
  end

  assign o_valid  = valid_r[7];
  assign o_result = result7_r;
  assign o_bad    = bad7_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_old_finite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[1] && !first1_r |-> o_old1_r[30-:FP_EXP_W] != '1);

  a_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[6] && !window_zero6_r && !dominate6_r && !frame_zero6_r |-> sig6_r[FP_SIG_W-1]);

  a_frame_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[5] && !window_zero5_r && !dominate5_r && !frame_zero5_r
      |-> magnitude5_r[MAG_W-1:1] != '0);
`endif

endmodule
