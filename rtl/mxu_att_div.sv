// FP32 divider by a radix-2 restoring recurrence, two quotient bits a cycle, rounded once.
module mxu_att_div
  import mxu_att_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_flush,
    input  logic  i_start,
    input  fp32_t i_num,
    input  fp32_t i_den,
    output logic  o_valid,
    output fp32_t o_quotient
);

  localparam int SIG_W = 24;
  localparam int EXP_W = 8;
  localparam int LZC_W = 5;
  localparam int QUO_W = SIG_W + 2;  // significand, guard and one more bit
  localparam int REM_W = SIG_W + 1;
  localparam int BITS_PER_CYCLE = 2;
  localparam int CYCLES = QUO_W / BITS_PER_CYCLE;
  localparam int STEP_W = $clog2(CYCLES + 1);
  localparam int QEXP_W = 11;
  localparam int BIAS = 127;
  localparam int DENORM_W = 2 * SIG_W + 2;
  localparam int DENORM_MAX = SIG_W + 2;

  typedef enum logic [1:0] {
    SPECIAL_NONE = 2'd0,
    SPECIAL_NAN  = 2'd1,
    SPECIAL_INF  = 2'd2,
    SPECIAL_ZERO = 2'd3
  } special_e;

  typedef enum logic [1:0] {
    STATE_IDLE   = 2'd0,
    STATE_DIVIDE = 2'd1,
    STATE_DENORM = 2'd2,
    STATE_ROUND  = 2'd3
  } state_e;

  // UNPACK
  logic                     num_sign;
  logic                     den_sign;
  logic        [ EXP_W-1:0] num_exp;
  logic        [ EXP_W-1:0] den_exp;
  logic        [ SIG_W-1:0] num_sig;
  logic        [ SIG_W-1:0] den_sig;
  logic        [ LZC_W-1:0] num_lead;
  logic        [ LZC_W-1:0] den_lead;
  logic                     num_zero;
  logic                     den_zero;
  logic                     num_inf;
  logic                     den_inf;
  logic                     num_nan;
  logic                     den_nan;
  special_e                 special;
  logic signed [QEXP_W-1:0] quo_exp;

  assign num_sign = i_num[31];
  assign den_sign = i_den[31];
  assign num_exp  = i_num[30-:EXP_W];
  assign den_exp  = i_den[30-:EXP_W];
  assign num_sig  = {num_exp != '0, i_num[SIG_W-2:0]};
  assign den_sig  = {den_exp != '0, i_den[SIG_W-2:0]};
  assign num_lead = LZC_W'(leading_zeros({num_sig, {(LEAD_W - SIG_W) {1'b1}}}));
  assign den_lead = LZC_W'(leading_zeros({den_sig, {(LEAD_W - SIG_W) {1'b1}}}));
  assign num_zero = num_sig == '0;
  assign den_zero = den_sig == '0;
  assign num_inf  = num_exp == '1 && i_num[SIG_W-2:0] == '0;
  assign den_inf  = den_exp == '1 && i_den[SIG_W-2:0] == '0;
  assign num_nan  = num_exp == '1 && i_num[SIG_W-2:0] != '0;
  assign den_nan  = den_exp == '1 && i_den[SIG_W-2:0] != '0;

  always_comb begin
    if (num_nan || den_nan || (num_zero && den_zero) || (num_inf && den_inf)) begin
      special = SPECIAL_NAN;
    end else if (num_inf || den_zero) begin
      special = SPECIAL_INF;
    end else if (num_zero || den_inf) begin
      special = SPECIAL_ZERO;
    end else begin
      special = SPECIAL_NONE;
    end
  end

  // Biased exponent of a quotient in [1, 2), subnormal inputs normalized
  assign quo_exp = $signed(
      QEXP_W'((num_exp == '0) ? EXP_W'(1) : num_exp)
  ) - $signed(
      QEXP_W'(num_lead)
  ) - $signed(
      QEXP_W'((den_exp == '0) ? EXP_W'(1) : den_exp)
  ) + $signed(
      QEXP_W'(den_lead)
  ) + $signed(
      QEXP_W'(BIAS)
  );

  // CONTROL
  state_e              state_r;
  logic   [STEP_W-1:0] count_r;
  logic                valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r <= STATE_IDLE;
      count_r <= '0;
      valid_r <= 1'b0;
    end else begin
      valid_r <= state_r == STATE_ROUND;
      case (state_r)
        STATE_IDLE: begin
          if (i_start) begin
            state_r <= STATE_DIVIDE;
            count_r <= STEP_W'(CYCLES);
          end
        end
        STATE_DIVIDE: begin
          count_r <= count_r - STEP_W'(1);
          if (count_r == STEP_W'(1)) begin
            state_r <= STATE_DENORM;
          end
        end
        STATE_DENORM: begin
          state_r <= STATE_ROUND;
        end
        default: begin
          state_r <= STATE_IDLE;
        end
      endcase
    end
  end

  // RECURRENCE
  // The partial remainder stays below twice the divisor, so it fits REM_W bits.
  logic        [ REM_W-1:0] rem_r;
  logic        [ SIG_W-1:0] divisor_r;
  logic        [ QUO_W-1:0] quo_r;
  logic                     sign_r;
  special_e                 special_r;
  logic signed [QEXP_W-1:0] exp_r;
  logic        [ REM_W-1:0] rem_nxt;
  logic        [ QUO_W-1:0] quo_nxt;

  always_comb begin
    rem_nxt = rem_r;
    quo_nxt = quo_r;
    for (int step = 0; step < BITS_PER_CYCLE; step++) begin
      logic [REM_W:0] diff;
      diff = {1'b0, rem_nxt} - {2'b0, divisor_r};
      quo_nxt = {quo_nxt[QUO_W-2:0], !diff[REM_W]};
      rem_nxt = diff[REM_W] ? {rem_nxt[REM_W-2:0], 1'b0} : {diff[REM_W-2:0], 1'b0};
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == STATE_IDLE && i_start) begin
      rem_r     <= REM_W'(num_sig << num_lead);
      divisor_r <= den_sig << den_lead;
      quo_r     <= '0;
      sign_r    <= num_sign ^ den_sign;
      special_r <= special;
      exp_r     <= quo_exp;
    end else if (state_r == STATE_DIVIDE) begin
      rem_r <= rem_nxt;
      quo_r <= quo_nxt;
    end
  end

  // DENORMALIZE
  // A quotient below 1 has its leading one a bit lower and one less in the exponent.
  logic        [   SIG_W-1:0] sig;
  logic                       guard;
  logic                       sticky;
  logic signed [  QEXP_W-1:0] exp_adj;
  logic        [DENORM_W-1:0] denorm;
  logic        [     LZC_W:0] denorm_shift;

  always_comb begin
    if (quo_r[QUO_W-1]) begin
      sig     = quo_r[QUO_W-1-:SIG_W];
      guard   = quo_r[1];
      sticky  = quo_r[0] || rem_r != '0;
      exp_adj = exp_r;
    end else begin
      sig     = quo_r[QUO_W-2-:SIG_W];
      guard   = quo_r[0];
      sticky  = rem_r != '0;
      exp_adj = exp_r - $signed(QEXP_W'(1));
    end
    if (exp_adj > 0) begin
      denorm_shift = '0;
    end else if (exp_adj < -$signed(QEXP_W'(DENORM_MAX - 1))) begin
      denorm_shift = (LZC_W + 1)'(DENORM_MAX);
    end else begin
      denorm_shift = (LZC_W + 1)'($signed(QEXP_W'(1)) - exp_adj);
    end
  end

  assign denorm = {sig, guard, {(DENORM_W - SIG_W - 1) {1'b0}}} >> denorm_shift;

  logic [SIG_W-2:0] field_r;
  logic             guard_r;
  logic             sticky_r;
  logic [EXP_W-1:0] exp_field_r;
  logic             overflow_r;

  always_ff @(posedge i_clk) begin
    if (state_r == STATE_DENORM) begin
      field_r     <= denorm[DENORM_W-2-:(SIG_W-1)];
      guard_r     <= denorm[DENORM_W-1-SIG_W];
      sticky_r    <= sticky || denorm[DENORM_W-2-SIG_W:0] != '0;
      exp_field_r <= (exp_adj > 0) ? exp_adj[EXP_W-1:0] : '0;
      overflow_r  <= exp_adj >= $signed(QEXP_W'(255));
    end
  end

  // ROUND
  logic               up;
  logic  [FP32_W-2:0] rounded;
  fp32_t              result;

  assign up = guard_r && (sticky_r || field_r[0]);
  assign rounded = {exp_field_r, field_r} + (FP32_W - 1)'(up);

  always_comb begin
    case (special_r)
      SPECIAL_NAN:  result = FP32_QNAN;
      SPECIAL_INF:  result = {sign_r, {EXP_W{1'b1}}, {(SIG_W - 1) {1'b0}}};
      SPECIAL_ZERO: result = {sign_r, {(FP32_W - 1) {1'b0}}};
      default: begin
        if (overflow_r || rounded[FP32_W-2-:EXP_W] == '1) begin
          result = {sign_r, {EXP_W{1'b1}}, {(SIG_W - 1) {1'b0}}};
        end else begin
          result = {sign_r, rounded};
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (state_r == STATE_ROUND) begin
      o_quotient <= result;
    end
  end

  assign o_valid = valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_start |-> state_r == STATE_IDLE);

  a_remainder_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      state_r == STATE_DIVIDE && special_r == SPECIAL_NONE |-> rem_r < {divisor_r, 1'b0});
`endif

endmodule
