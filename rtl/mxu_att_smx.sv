// Softmax weights: block maximum, running maximum, exp2 weights and row sums.
module mxu_att_smx
  import mxu_att_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Only G of each context is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input att_ctx_t [N_BANKS-1:0] i_ctx,
    /* verilator lint_on UNUSEDSIGNAL */

    // SCORES
    input  att_score_t i_score,
    output logic       o_score_ready,

    // WEIGHTS
    output logic      o_pblk_valid,
    output att_pblk_t o_pblk,
    input  logic      i_pblk_release,

    // ROW STATE
    output att_bank_evt_t               o_lfin,
    output att_rows_t     [N_BANKS-1:0] o_rows
);

  // SIZES
  localparam int LANES = SCORES_PER_BEAT;
  localparam int GROUPS = BLOCK_TOKENS / SCORES_PER_BEAT;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int BEATS = G_MAX * GROUPS;
  localparam int BEAT_W = $clog2(BEATS);
  localparam int BUFFERS = 3;  // two leave pv idle between D = 64 blocks
  localparam int BUFFER_W = $clog2(BUFFERS);
  localparam int GRID_W = 10;  // x is a multiple of 2^-10
  localparam int INDEX_W = GRID_W;
  localparam int MAG_W = 25;  // |t| below 2^15 in units of 2^-10
  localparam int INT_W = MAG_W - GRID_W;
  localparam int Q_W = MAG_W + 2;
  localparam int CEIL_W = 17;
  localparam int NEG_W = Q_W + 1;
  localparam int N_W = 5;
  localparam int SUM_W = 21;  // 16 weights of at most 2^16
  localparam int LZC_W = 5;

  // FP32 FIELDS
  localparam int EXP_W = 8;
  localparam int FRAC_W = 23;
  localparam int SIG_W = FRAC_W + 1;
  localparam int L_EXP_W = 19;
  localparam logic [EXP_W-1:0] EXP_RANGE = 8'd142;  // 2^15
  localparam logic [EXP_W-1:0] EXP_ALIGN = 8'd141;  // units of 2^-10 with one spare bit
  localparam logic [EXP_W-1:0] EXP_BIAS = 8'd127;
  localparam int ALIGN_FRAME_W = 2 * MAG_W + 1;
  localparam int ALIGN_MAX = MAG_W + 1;  // every bit is below the guard
  localparam int ALIGN_DIST_W = $clog2(ALIGN_MAX + 1);

  // RANGE OF THE INTEGER PATH
  // Scores in range give ceilings in [-32767, 32768], so out-of-range scores saturate there.
  localparam logic signed [CEIL_W-1:0] CEIL_MIN = -17'sd32767;
  localparam logic signed [CEIL_W-1:0] CEIL_MAX = 17'sd32768;
  localparam logic signed [Q_W-1:0] Q_MIN = -27'sd33554432;  // -2^25
  localparam logic signed [Q_W-1:0] Q_MAX = 27'sd33554432;
  localparam logic signed [NEG_W-1:0] NEG_ZERO = NEG_W'(17 << GRID_W);  // n = 17 and up

  // L UPDATE
  localparam int SMALL_W = SIG_W + 2;  // significand, guard and round
  localparam int ADD_W = SMALL_W + 1;
  localparam int DIST_W = 5;
  localparam int SMALL_FRAME_W = SMALL_W + 2 ** DIST_W;
  localparam logic [DIST_W-1:0] DIST_MAX = '1;
  localparam logic signed [L_EXP_W-1:0] SUM_EXP_TOP = 19'sd4;  // bit 20 of a sum is 2^4
  localparam logic signed [L_EXP_W-1:0] BIASED_INF = 19'sd255;

  // STAGES, counted in cycles after the beat is on the port
  localparam int ST_ALIGN = 1;
  localparam int ST_ROUND = 2;
  localparam int ST_MAX = 3;
  localparam int ST_UPDATE = 4;
  localparam int ST_INDEX = 8;
  localparam int ST_TABLE = 9;
  localparam int ST_WEIGHT = 10;
  localparam int ST_SUM = 11;
  localparam int ST_NORM = 12;
  localparam int ST_SWAP = 13;
  localparam int ST_ADD = 14;
  localparam int ST_PACK = 15;
  localparam int STAGES = ST_PACK + 1;

  typedef logic signed [CEIL_W-1:0] ceil_t;
  typedef logic [BUFFER_W-1:0] buffer_ptr_t;
  typedef logic [LANES-1:0][Q_W-1:0] q_beat_t;

  typedef struct packed {
    logic                 bank;
    logic [BUFFER_W-1:0]  buffer;
    logic                 first;
    logic                 last;
    logic [ROW_SEL_W-1:0] row;
    logic [GROUP_W-1:0]   group;
    logic [LANES-1:0]     mask;
    logic [RESCALE_W-1:0] rescale;  // from ST_UPDATE on, last group only
  } beat_t;

  typedef struct packed {
    logic             sign;
    logic             range;
    logic [MAG_W-1:0] magnitude;  // truncated, units of 2^-10
    logic             guard;
    logic             sticky;
  } aligned_t;

  function automatic ceil_t ceil_max(input ceil_t a, input ceil_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic buffer_ptr_t next_ptr(input buffer_ptr_t ptr);
    return (ptr == buffer_ptr_t'(BUFFERS - 1)) ? '0 : ptr + buffer_ptr_t'(1);
  endfunction

  // BEAT PIPELINE CONTROL
  logic          [ STAGES-1:1] stage_valid_r;
  beat_t                       beat_r         [ST_ALIGN:ST_PACK];
  beat_t                       beat_in;
  logic          [ BEAT_W-1:0] beat_count_r;
  logic                        block_start;

  // WEIGHT BUFFERS
  att_pblk_t                   buffer_r       [         BUFFERS];
  logic          [BUFFERS-1:0] busy_r;
  logic          [BUFFERS-1:0] full_r;
  buffer_ptr_t                 write_ptr_r;
  buffer_ptr_t                 read_ptr_r;
  buffer_ptr_t                 block_buffer_r;
  logic                        block_done;

  // ROW STATE
  ceil_t                       m_r            [         N_BANKS] [G_MAX];
  fp32_t                       l_r            [         N_BANKS] [G_MAX];
  logic          [  G_MAX-1:0] row_nan_r      [         N_BANKS];
  logic          [N_BANKS-1:0] invalid_r;
  logic          [N_BANKS-1:0] range_r;
  att_bank_evt_t               lfin_r;

  // PORT
  assign block_start   = i_score.valid && beat_count_r == '0;

  assign o_score_ready = i_rst_n && beat_count_r == '0 && !busy_r[write_ptr_r];

  always_comb begin
    beat_in.bank    = i_score.blk.bank;
    beat_in.buffer  = block_start ? write_ptr_r : block_buffer_r;
    beat_in.first   = i_score.blk.first;
    beat_in.last    = i_score.blk.last;
    beat_in.row     = i_score.row;
    beat_in.group   = i_score.group;
    beat_in.mask    = i_score.blk.mask[i_score.group*LANES+:LANES];
    beat_in.rescale = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      stage_valid_r <= '0;
      beat_count_r  <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[STAGES-2:1], i_score.valid};
      if (i_score.valid) beat_count_r <= beat_count_r + BEAT_W'(1);
    end
  end

  // STAGE 1: SCORE REGISTER AND ALIGNMENT
  logic     [LANES-1:0][FP32_W-1:0] score_r;
  logic                             score_q_nan_r;
  logic                             score_k_nan_r;
  aligned_t [LANES-1:0]             aligned;

  always_ff @(posedge i_clk) begin
    if (i_score.valid) begin
      score_r       <= i_score.t;
      score_q_nan_r <= i_score.q_nan;
      score_k_nan_r <= i_score.k_nan;
    end
  end

  // |t| x 2^10 = {significand, 0} x 2^(EXP_ALIGN - exponent). Shifts past the frame only
  // make the sticky bit.
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      logic [EXP_W-1:0] exponent;
      logic [EXP_W-1:0] exponent_eff;
      logic [EXP_W-1:0] distance_raw;
      logic [ALIGN_DIST_W-1:0] distance;
      logic [ALIGN_FRAME_W-1:0] frame;
      exponent = score_r[i][FP32_W-2-:EXP_W];
      exponent_eff = (exponent == '0) ? EXP_W'(1) : exponent;
      aligned[i].sign = score_r[i][FP32_W-1];
      aligned[i].range = exponent >= EXP_RANGE;
      distance_raw = EXP_ALIGN - exponent_eff;
      if (aligned[i].range) begin
        distance = '0;
      end else if (distance_raw > EXP_W'(ALIGN_MAX)) begin
        distance = ALIGN_DIST_W'(ALIGN_MAX);
      end else begin
        distance = distance_raw[ALIGN_DIST_W-1:0];
      end
      frame = {exponent != '0, score_r[i][FRAC_W-1:0], 1'b0, (MAG_W + 1)'(0)} >> distance;
      aligned[i].magnitude = frame[ALIGN_FRAME_W-1-:MAG_W];
      aligned[i].guard = frame[MAG_W];
      aligned[i].sticky = |frame[MAG_W-1:0];
    end
  end

  // Range rule, on rows below G only
  logic             row_in_g;
  logic             range_hit;
  logic             row_nan_hit;
  logic             bank_clear;
  logic [G_MAX-1:0] row_onehot;

  assign row_in_g = {1'b0, beat_r[ST_ALIGN].row} < i_ctx[beat_r[ST_ALIGN].bank].g;
  always_comb begin
    range_hit = 1'b0;
    for (int i = 0; i < LANES; i++) begin
      range_hit = range_hit || (aligned[i].range && beat_r[ST_ALIGN].mask[i]);
    end
    range_hit = range_hit && row_in_g;
  end
  assign bank_clear = beat_r[ST_ALIGN].first && beat_r[ST_ALIGN].row == '0
      && beat_r[ST_ALIGN].group == '0;
  assign row_onehot = G_MAX'(1) << beat_r[ST_ALIGN].row;
  assign row_nan_hit = score_q_nan_r || score_k_nan_r || range_hit;

  // NaN and range state, cleared by the first beat of a command
  always_ff @(posedge i_clk) begin
    if (stage_valid_r[ST_ALIGN]) begin
      row_nan_r[beat_r[ST_ALIGN].bank] <= (bank_clear ? '0 : row_nan_r[beat_r[ST_ALIGN].bank])
          | (row_nan_hit ? row_onehot : '0);
      invalid_r[beat_r[ST_ALIGN].bank] <= (!bank_clear && invalid_r[beat_r[ST_ALIGN].bank])
          || (score_q_nan_r && row_in_g) || score_k_nan_r;
      range_r[beat_r[ST_ALIGN].bank] <= (!bank_clear && range_r[beat_r[ST_ALIGN].bank])
          || range_hit;
    end
  end

  aligned_t [LANES-1:0] aligned_r;

  always_ff @(posedge i_clk) begin
    if (stage_valid_r[ST_ALIGN]) aligned_r <= aligned;
  end

  // STAGE 2: GRID ROUNDING AND CEILING
  // -(a + b) is ~a + 1 - b, so one increment makes each signed result.
  q_beat_t             q_beat;
  ceil_t   [LANES-1:0] ceiling;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      logic sign;
      logic round_up;
      logic fraction;
      sign = aligned_r[i].sign;
      round_up = aligned_r[i].guard && (aligned_r[i].sticky || aligned_r[i].magnitude[0]);
      fraction = |aligned_r[i].magnitude[GRID_W-1:0] || aligned_r[i].guard || aligned_r[i].sticky;
      if (aligned_r[i].range) begin
        q_beat[i]  = sign ? Q_MIN : Q_MAX;
        ceiling[i] = sign ? CEIL_MIN : CEIL_MAX;
      end else begin
        q_beat[i] = ({2'b00, aligned_r[i].magnitude} ^ {Q_W{sign}}) + Q_W'(round_up ^ sign);
        ceiling[i] = ({2'b00, aligned_r[i].magnitude[MAG_W-1-:INT_W]} ^ {CEIL_W{sign}})
            + CEIL_W'(sign || fraction);
      end
    end
  end

  q_beat_t             q_r       [ST_MAX:ST_INDEX];
  ceil_t   [LANES-1:0] ceiling_r;

  always_ff @(posedge i_clk) begin
    if (stage_valid_r[ST_ROUND]) begin
      q_r[ST_MAX] <= q_beat;
      ceiling_r   <= ceiling;
    end
    for (int s = ST_MAX + 1; s <= ST_INDEX; s++) begin
      if (stage_valid_r[s-1]) q_r[s] <= q_r[s-1];
    end
  end

  // STAGE 3: BLOCK MAXIMUM OF A ROW
  // Masked tokens count as CEIL_MIN, so a block with no token leaves m unchanged.
  ceil_t [LANES-1:0] candidate;
  ceil_t             row_max;
  ceil_t             row_max_r;

  always_comb begin
    ceil_t pair_low;
    ceil_t pair_high;
    ceil_t previous;
    for (int i = 0; i < LANES; i++) begin
      candidate[i] = beat_r[ST_MAX].mask[i] ? ceiling_r[i] : CEIL_MIN;
    end
    previous  = (beat_r[ST_MAX].group == '0) ? CEIL_MIN : row_max_r;
    pair_low  = ceil_max(candidate[0], candidate[1]);
    pair_high = ceil_max(candidate[2], candidate[3]);
    row_max   = ceil_max(ceil_max(pair_low, pair_high), previous);
  end

  always_ff @(posedge i_clk) begin
    if (stage_valid_r[ST_MAX]) row_max_r <= row_max;
  end

  // STAGE 4: RUNNING MAXIMUM AND RESCALE
  logic                        update;
  ceil_t                       m_old;
  logic signed [     CEIL_W:0] m_diff;
  ceil_t                       m_new;
  logic        [RESCALE_W-1:0] update_rescale;
  ceil_t                       m_row_r;
  logic        [ROW_SEL_W-1:0] m_row_owner_r;

  assign update = stage_valid_r[ST_UPDATE] && beat_r[ST_UPDATE].group == GROUP_W'(GROUPS - 1);
  assign m_old  = m_r[beat_r[ST_UPDATE].bank][beat_r[ST_UPDATE].row];
  assign m_diff = {row_max_r[CEIL_W-1], row_max_r} - {m_old[CEIL_W-1], m_old};

  always_comb begin
    if (beat_r[ST_UPDATE].first) begin
      m_new = row_max_r;
      update_rescale = '0;
    end else if (m_diff > 0) begin
      m_new = row_max_r;
      update_rescale = m_diff[RESCALE_W-1:0];
    end else begin
      m_new = m_old;
      update_rescale = '0;
    end
  end

  // The next row's maximum arrives four cycles later, after the last group of this row
  // has taken m_row_r in ST_INDEX.
  always_ff @(posedge i_clk) begin
    if (update) begin
      m_r[beat_r[ST_UPDATE].bank][beat_r[ST_UPDATE].row] <= m_new;
      m_row_r <= m_new;
      m_row_owner_r <= beat_r[ST_UPDATE].row;
    end
  end

  // BEAT PIPELINE
  always_ff @(posedge i_clk) begin
    if (i_score.valid) beat_r[ST_ALIGN] <= beat_in;
    for (int s = ST_ALIGN + 1; s < STAGES; s++) begin
      if (stage_valid_r[s-1]) beat_r[s] <= beat_r[s-1];
    end
    if (stage_valid_r[ST_UPDATE]) beat_r[ST_UPDATE+1].rescale <= update_rescale;
  end

  // STAGE 8: EXPONENT SPLIT
  // -x = m - RNE(t) in units of 2^-10 = 1024 n + r
  logic signed [NEG_W-1:0]              neg_x   [LANES];
  logic        [LANES-1:0][INDEX_W-1:0] index_r;
  logic        [LANES-1:0][    N_W-1:0] shift_r;
  logic        [LANES-1:0]              zero_r;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      neg_x[i] = NEG_W'($signed({m_row_r, GRID_W'(0)})) - NEG_W'($signed(q_r[ST_INDEX][i]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_valid_r[ST_INDEX]) begin
      for (int i = 0; i < LANES; i++) begin
        index_r[i] <= neg_x[i][INDEX_W-1:0];
        zero_r[i]  <= !beat_r[ST_INDEX].mask[i] || neg_x[i] < 0 || neg_x[i] >= NEG_ZERO;
        shift_r[i] <= neg_x[i][INDEX_W+:N_W];
      end
    end
  end

  // STAGE 9: TABLE
  weight_t [LANES-1:0] table_value;
  weight_t [LANES-1:0] table_r;
  logic    [LANES-1:0] [N_W-1:0] table_shift_r;
  logic    [LANES-1:0] table_zero_r;

  for (genvar i = 0; i < LANES; i++) begin : g_table
    mxu_att_exp2 u_exp2 (
        .i_index(index_r[i]),
        .o_value(table_value[i])
    );
  end

  always_ff @(posedge i_clk) begin
    if (stage_valid_r[ST_TABLE]) begin
      table_r       <= table_value;
      table_shift_r <= shift_r;
      table_zero_r  <= zero_r;
    end
  end

  // STAGE 10: WEIGHT
  // p = RNE(T / 2^n) for n <= 16, and 0 for larger n and masked tokens
  weight_t [LANES-1:0] weight;
  weight_t [LANES-1:0] weight_r;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      logic [2*P_W-1:0] frame;
      logic [P_W-1:0] truncated;
      logic round_up;
      frame = {table_r[i], P_W'(0)} >> table_shift_r[i];
      truncated = frame[2*P_W-1-:P_W];
      round_up = frame[P_W-1] && (|frame[P_W-2:0] || truncated[0]);
      weight[i] = table_zero_r[i] ? '0 : truncated + P_W'(round_up);
    end
  end

  assign block_done = stage_valid_r[ST_WEIGHT] && beat_r[ST_WEIGHT].row == ROW_SEL_W'(G_MAX - 1)
      && beat_r[ST_WEIGHT].group == GROUP_W'(GROUPS - 1);

  always_ff @(posedge i_clk) begin
    if (stage_valid_r[ST_WEIGHT]) weight_r <= weight;
  end

  // STAGE 11: ROW SUM
  logic [SUM_W-1:0] sum_r;

  // Reset, because the restart at group 0 does not keep an unknown sum from reaching the
  // first row in gate-level simulation.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_r <= '0;
    end else if (stage_valid_r[ST_SUM]) begin
      sum_r <= ((beat_r[ST_SUM].group == '0) ? SUM_W'(0) : sum_r) + SUM_W'(weight_r[0])
          + SUM_W'(weight_r[1]) + SUM_W'(weight_r[2]) + SUM_W'(weight_r[3]);
    end
  end

  // STAGE 12: OPERANDS OF THE L UPDATE
  // l = RNE_FP32(l_old x 2^-rescale + sum x 2^-16). Both terms are positive, so the add
  // needs no cancellation path.
  logic                      row_end_norm;
  logic        [ FP32_W-2:0] l_old;  // l is never negative
  logic        [  LZC_W-1:0] sum_zeros;
  logic        [  SIG_W-1:0] sum_sig;
  logic signed [L_EXP_W-1:0] sum_exp;
  logic        [  SIG_W-1:0] old_sig;
  logic signed [L_EXP_W-1:0] old_exp;
  logic                      old_zero;
  logic        [  EXP_W-1:0] old_field;

  assign row_end_norm = stage_valid_r[ST_NORM] && beat_r[ST_NORM].group == GROUP_W'(GROUPS - 1);
  // A first block takes zero rather than l_r, which is unwritten before a bank's first block.
  // Its exponent would otherwise set the alignment shift and leave l unknown at gate level.
  assign l_old = beat_r[ST_NORM].first ? '0
      : l_r[beat_r[ST_NORM].bank][beat_r[ST_NORM].row][FP32_W-2:0];
  assign old_field = l_old[FP32_W-2-:EXP_W];
  assign old_zero = beat_r[ST_NORM].first || l_old == '0;
  assign old_sig = {old_field != '0, l_old[FRAC_W-1:0]};
  assign old_exp = L_EXP_W'((old_field == '0) ? EXP_W'(1) : old_field) - L_EXP_W'(EXP_BIAS)
      - L_EXP_W'(beat_r[ST_NORM].rescale);
  assign sum_zeros = LZC_W'(leading_zeros({sum_r, {(LEAD_W - SUM_W) {1'b1}}}));
  assign sum_sig = {sum_r << sum_zeros, (SIG_W - SUM_W)'(0)};
  assign sum_exp = SUM_EXP_TOP - L_EXP_W'(sum_zeros);

  logic        [  SIG_W-1:0] old_sig_r;
  logic signed [L_EXP_W-1:0] old_exp_r;
  logic                      old_zero_r;
  logic        [  SIG_W-1:0] sum_sig_r;
  logic signed [L_EXP_W-1:0] sum_exp_r;
  logic                      sum_zero_r;

  always_ff @(posedge i_clk) begin
    if (row_end_norm) begin
      old_sig_r  <= old_sig;
      old_exp_r  <= old_exp;
      old_zero_r <= old_zero;
      sum_sig_r  <= sum_sig;
      sum_exp_r  <= sum_exp;
      sum_zero_r <= sum_r == '0;
    end
  end

  // STAGE 13: ORDER BY EXPONENT
  logic                      row_end_swap;
  logic                      old_larger;
  logic signed [L_EXP_W-1:0] old_ahead;
  logic signed [L_EXP_W-1:0] sum_ahead;
  logic signed [L_EXP_W-1:0] distance_raw;
  logic        [  SIG_W-1:0] big_sig;
  logic signed [L_EXP_W-1:0] big_exp;
  logic        [  SIG_W-1:0] small_sig;
  logic        [ DIST_W-1:0] distance;

  assign row_end_swap = stage_valid_r[ST_SWAP] && beat_r[ST_SWAP].group == GROUP_W'(GROUPS - 1);
  assign old_ahead = old_exp_r - sum_exp_r;
  assign sum_ahead = sum_exp_r - old_exp_r;
  assign old_larger = sum_zero_r || (!old_zero_r && old_ahead >= 0);
  assign big_sig = old_larger ? old_sig_r : sum_sig_r;
  assign big_exp = old_larger ? old_exp_r : sum_exp_r;
  assign distance_raw = old_larger ? old_ahead : sum_ahead;

  always_comb begin
    if (old_larger ? sum_zero_r : old_zero_r) begin
      small_sig = '0;
    end else begin
      small_sig = old_larger ? sum_sig_r : old_sig_r;
    end
    distance = (distance_raw > L_EXP_W'(DIST_MAX)) ? DIST_MAX : distance_raw[DIST_W-1:0];
  end

  logic        [  SIG_W-1:0] big_sig_r;
  logic signed [L_EXP_W-1:0] big_exp_r;
  logic        [  SIG_W-1:0] small_sig_r;
  logic        [ DIST_W-1:0] distance_r;
  logic                      both_zero_r;

  always_ff @(posedge i_clk) begin
    if (row_end_swap) begin
      big_sig_r   <= big_sig;
      big_exp_r   <= big_exp;
      small_sig_r <= small_sig;
      distance_r  <= distance;
      both_zero_r <= old_zero_r && sum_zero_r;
    end
  end

  // STAGE 14: ALIGN AND ADD
  logic                     row_end_add;
  logic [SMALL_FRAME_W-1:0] small_frame;
  logic [        ADD_W-1:0] add_sum;
  logic                     add_sticky;

  assign row_end_add = stage_valid_r[ST_ADD] && beat_r[ST_ADD].group == GROUP_W'(GROUPS - 1);
  assign small_frame = {small_sig_r, 2'b00, (2 ** DIST_W)'(0)} >> distance_r;
  assign add_sum = {1'b0, big_sig_r, 2'b00} + {1'b0, small_frame[SMALL_FRAME_W-1-:SMALL_W]};
  assign add_sticky = |small_frame[2**DIST_W-1:0];

  logic        [  ADD_W-1:0] add_sum_r;
  logic                      add_sticky_r;
  logic signed [L_EXP_W-1:0] add_biased_r;
  logic                      add_zero_r;

  always_ff @(posedge i_clk) begin
    if (row_end_add) begin
      add_sum_r    <= add_sum;
      add_sticky_r <= add_sticky;
      add_biased_r <= big_exp_r + L_EXP_W'(EXP_BIAS);
      add_zero_r   <= both_zero_r;
    end
  end

  // STAGE 15: NORMALIZE, ROUND AND PACK
  logic                      row_end_pack;
  logic                      carry;
  logic        [  SIG_W-1:0] kept;
  logic                      guard;
  logic                      sticky;
  logic        [    SIG_W:0] rounded;
  logic signed [L_EXP_W-1:0] biased;
  fp32_t                     l_new;

  assign row_end_pack = stage_valid_r[ST_PACK] && beat_r[ST_PACK].group == GROUP_W'(GROUPS - 1);
  assign carry = add_sum_r[ADD_W-1];
  assign kept = carry ? add_sum_r[ADD_W-1-:SIG_W] : add_sum_r[ADD_W-2-:SIG_W];
  assign guard = carry ? add_sum_r[2] : add_sum_r[1];
  assign sticky = add_sticky_r || add_sum_r[0] || (carry && add_sum_r[1]);
  assign rounded = {1'b0, kept} + (SIG_W + 1)'(guard && (sticky || kept[0]));
  assign biased = add_biased_r + L_EXP_W'(carry) + L_EXP_W'(rounded[SIG_W]);

  // Only range rows can leave the normal range, and their l is not used.
  always_comb begin
    if (add_zero_r || biased <= 0) begin
      l_new = '0;
    end else if (biased >= BIASED_INF) begin
      l_new = {1'b0, {EXP_W{1'b1}}, FRAC_W'(0)};
    end else if (rounded[SIG_W]) begin
      l_new = {1'b0, biased[EXP_W-1:0], rounded[SIG_W-1:1]};
    end else begin
      l_new = {1'b0, biased[EXP_W-1:0], rounded[FRAC_W-1:0]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_end_pack) l_r[beat_r[ST_PACK].bank][beat_r[ST_PACK].row] <= l_new;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      lfin_r <= '0;
    end else begin
      lfin_r.valid <= row_end_pack && beat_r[ST_PACK].last
          && beat_r[ST_PACK].row == ROW_SEL_W'(G_MAX - 1);
      lfin_r.bank <= beat_r[ST_PACK].bank;
    end
  end

  // WEIGHT BUFFERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      busy_r      <= '0;
      full_r      <= '0;
      write_ptr_r <= '0;
      read_ptr_r  <= '0;
    end else begin
      if (block_start) begin
        busy_r[write_ptr_r] <= 1'b1;
        write_ptr_r         <= next_ptr(write_ptr_r);
      end
      if (block_done) full_r[beat_r[ST_WEIGHT].buffer] <= 1'b1;
      if (i_pblk_release) begin
        busy_r[read_ptr_r] <= 1'b0;
        full_r[read_ptr_r] <= 1'b0;
        read_ptr_r         <= next_ptr(read_ptr_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (block_start) begin
      buffer_r[write_ptr_r].blk <= i_score.blk;
      block_buffer_r <= write_ptr_r;
    end
    if (update) begin
      buffer_r[beat_r[ST_UPDATE].buffer].rescale[beat_r[ST_UPDATE].row] <= update_rescale;
    end
    if (stage_valid_r[ST_WEIGHT]) begin
      for (int i = 0; i < LANES; i++) begin
        buffer_r[beat_r[ST_WEIGHT].buffer]
            .p[beat_r[ST_WEIGHT].row][beat_r[ST_WEIGHT].group*LANES+i] <= weight[i];
      end
    end
  end

  // OUTPUTS
  assign o_pblk_valid = full_r[read_ptr_r];
  assign o_pblk = buffer_r[read_ptr_r];
  assign o_lfin = lfin_r;

  always_comb begin
    for (int b = 0; b < N_BANKS; b++) begin
      for (int g = 0; g < G_MAX; g++) begin
        o_rows[b].l[g] = l_r[b][g];
      end
      o_rows[b].row_nan = row_nan_r[b];
      o_rows[b].invalid = invalid_r[b];
      o_rows[b].range   = range_r[b];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      block_start |-> o_score_ready);

  a_beats_consecutive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_score.valid && beat_count_r != BEAT_W'(BEATS - 1) |=> i_score.valid);

  a_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_score.valid |-> {i_score.row, i_score.group} == beat_count_r);

  a_release_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_pblk_release |-> o_pblk_valid);

  a_pblk_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_pblk_valid && !i_pblk_release |=> o_pblk_valid);

  a_pblk_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_pblk_valid && !i_pblk_release |=> $stable(
      o_pblk
  ));

  a_write_owned_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      stage_valid_r[ST_WEIGHT] |-> busy_r[beat_r[ST_WEIGHT].buffer]
      && !full_r[beat_r[ST_WEIGHT].buffer]);

  a_m_row_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      stage_valid_r[ST_INDEX] |-> m_row_owner_r == beat_r[ST_INDEX].row);

  for (genvar i = 0; i < LANES; i++) begin : g_assert_lane
    a_x_not_positive :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
        stage_valid_r[ST_INDEX] && beat_r[ST_INDEX].mask[i] |-> neg_x[i] >= 0);
  end

  a_first_rescale :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_pblk_valid && o_pblk.blk.first |-> o_pblk.rescale == '0);

  a_reset_quiet :
  assert property (@(posedge i_clk) $past(!i_rst_n) |-> !o_pblk_valid && !o_lfin.valid);
`endif

endmodule
