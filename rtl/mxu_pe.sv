// Dot-product cell: Booth rows of every K pair and the accumulator in one carry-save tree.
module mxu_pe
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
    input logic i_gate_en,
    input logic i_scan_en,  // every gated clock runs

    input logic    i_valid,  // array step
    input logic    i_load,   // step 0 of a chain
    input logic    i_fp,
    input a_opnd_t i_a,
    input b_opnd_t i_b,

    output pe_out_t o_pe
);

  localparam int PLACED_ROWS = 2 * LANES;

  // Bias of each lane row after its top bit is inverted, and the fill that brings
  // the lane total to LANE_BIAS. Row 0 is widened by two bits so that the fill
  // lands above it and needs no row of its own.
  localparam int ROW0_W = SEL_LO_W + 2;
  localparam int ROW_BIAS = 2 ** (ROW0_W - 1) + 2 ** (SEL_LO_W - 1 + 2) + 2 ** (MUL_LO_W - 1 + 4) +
      2 ** (SEL_HI_W - 1) + 2 ** (SEL_HI_W - 1 + 2) + 2 ** (MUL_HI_W - 1 + 4);
  localparam logic [LANE_W-1:0] LANE_FILL = LANE_W'(2 ** (LANE_W - 1) - ROW_BIAS);

  typedef logic [LANE_W-1:0] lane_vec_t;
  typedef logic [WIN_W-1:0] win_vec_t;

  localparam int TREE_DEPTH = tree_depth(PLACED_ROWS);

  // LANE COMPRESSION
  logic [LANES-1:0][LANE_W-1:0] lane_sum;
  logic [LANES-1:0][LANE_W-1:0] lane_carry;
  logic [LANES-1:0] lane_active;
  fp_class_t [LANES-1:0] a_fp;
  fp_class_t [LANES-1:0] b_fp;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_lane_t a;
    b_lane_t b;
    logic [DIGITS-1:0][SEL_LO_W-1:0] lo;
    logic [DIGITS-1:0][SEL_HI_W-1:0] hi;
    logic [MUL_LO_W-1:0] lo2;
    logic [MUL_HI_W-1:0] hi2;
    lane_vec_t row_lo0;
    lane_vec_t row_lo1;
    lane_vec_t row_lo2;
    lane_vec_t row_hi0;
    lane_vec_t row_hi1;
    lane_vec_t row_hi2;
    lane_vec_t lo_sum;
    lane_vec_t lo_carry;
    lane_vec_t hi_sum;
    lane_vec_t hi_carry;
    lane_vec_t mid_sum;
    lane_vec_t mid_carry;
    logic [LANE_W-2:0] lo_major;
    logic [LANE_W-2:0] hi_major;
    logic [LANE_W-2:0] mid_major;
    logic [LANE_W-2:0] out_major;

    assign a = i_a[lane];
    assign b = i_b[lane];
    assign a_fp[lane] = a.fp;
    assign b_fp[lane] = b.fp;
    assign lane_active[lane] = (a.nz_lo && b.nz_lo) || (a.nz_hi && b.nz_hi);

    // BOOTH SELECT
    // Zero digits give zero rows, which isolates the compressors below.
    for (genvar digit = 0; digit < DIGITS; digit++) begin : g_digit
      booth_t digit_lo;
      booth_t digit_hi;

      assign digit_lo = b.digit_lo[digit];
      assign digit_hi = b.digit_hi[digit];
      assign lo[digit] = (({SEL_LO_W{digit_lo.one}} & {a.mul_lo[MUL_LO_W-1], a.mul_lo}) |
                          ({SEL_LO_W{digit_lo.two}} & {a.mul_lo, 1'b0})) ^
          {SEL_LO_W{digit_lo.neg}};
      assign hi[digit] = (({SEL_HI_W{digit_hi.one}} & {a.mul_hi[MUL_HI_W-1], a.mul_hi}) |
                          ({SEL_HI_W{digit_hi.two}} & {a.mul_hi, 1'b0})) ^
          {SEL_HI_W{digit_hi.neg}};
    end
    assign lo2 = {MUL_LO_W{b.msb_lo}} & a.mul_lo;
    assign hi2 = {MUL_HI_W{b.msb_hi}} & a.mul_hi;

    // Rows at weights 1, 4 and 16. The +1 of a negated row sits in a free low bit
    // of the next row of its group.
    assign row_lo0 = LANE_W'({!lo[0][SEL_LO_W-1], {2{lo[0][SEL_LO_W-1]}}, lo[0][SEL_LO_W-2:0]}) |
        LANE_FILL;
    assign row_lo1 = LANE_W'({!lo[1][SEL_LO_W-1], lo[1][SEL_LO_W-2:0], 1'b0, b.digit_lo[0].neg});
    assign row_lo2 = LANE_W'({!lo2[MUL_LO_W-1], lo2[MUL_LO_W-2:0], 1'b0, b.digit_lo[1].neg, 2'b00});
    assign row_hi0 = LANE_W'({!hi[0][SEL_HI_W-1], hi[0][SEL_HI_W-2:0]});
    assign row_hi1 = LANE_W'({!hi[1][SEL_HI_W-1], hi[1][SEL_HI_W-2:0], 1'b0, b.digit_hi[0].neg});
    assign row_hi2 = LANE_W'({!hi2[MUL_HI_W-1], hi2[MUL_HI_W-2:0], 1'b0, b.digit_hi[1].neg, 2'b00});

    // LANE TREE
    // Every vector is nonnegative and the total stays below 2^LANE_W, so no
    // carry leaves the top bit.
    assign lo_sum = row_lo0 ^ row_lo1 ^ row_lo2;
    assign lo_major = (LANE_W - 1)'((row_lo0 & row_lo1) | (row_lo0 & row_lo2) | (row_lo1 & row_lo2));
    assign lo_carry = {lo_major, 1'b0};
    assign hi_sum = row_hi0 ^ row_hi1 ^ row_hi2;
    assign hi_major = (LANE_W - 1)'((row_hi0 & row_hi1) | (row_hi0 & row_hi2) | (row_hi1 & row_hi2));
    assign hi_carry = {hi_major, 1'b0};
    assign mid_sum = lo_sum ^ lo_carry ^ hi_sum;
    assign mid_major = (LANE_W - 1)'((lo_sum & lo_carry) | (lo_sum & hi_sum) | (lo_carry & hi_sum));
    assign mid_carry = {mid_major, 1'b0};
    assign out_major = (LANE_W - 1)'((mid_sum & mid_carry) | (mid_sum & hi_carry) | (mid_carry & hi_carry));
    assign lane_sum[lane] = mid_sum ^ mid_carry ^ hi_carry;
    assign lane_carry[lane] = {out_major, 1'b0};
  end

  // PLACEMENT AND SIDE DATA
  logic [PLACED_ROWS-1:0][WIN_W-1:0] placed;

  mxu_fpal #(
      .LANES(LANES)
  ) u_fpal (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_side_en   (i_valid && i_fp),
      .i_load      (i_load),
      .i_a_fp      (a_fp),
      .i_b_fp      (b_fp),
      .i_lane_sum  (lane_sum),
      .i_lane_carry(lane_carry),
      .o_row       (placed),
      .o_side      (o_pe.side)
  );

  // WINDOW TREE
  logic [TREE_DEPTH:0][PLACED_ROWS-1:0][WIN_W-1:0] tree  /*verilator split_var*/;

  assign tree[0] = placed;

  for (genvar level = 0; level < TREE_DEPTH; level++) begin : g_level
    localparam int IN_ROWS = tree_rows(PLACED_ROWS, level);
    localparam int GROUPS = IN_ROWS / 3;
    localparam int OUT_ROWS = tree_rows(PLACED_ROWS, level + 1);

    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      win_vec_t x;
      win_vec_t y;
      win_vec_t z;
      logic [WIN_W-2:0] major;

      assign x = tree[level][3*group];
      assign y = tree[level][3*group+1];
      assign z = tree[level][3*group+2];
      assign major = (WIN_W - 1)'((x & y) | (x & z) | (y & z));
      assign tree[level+1][2*group] = x ^ y ^ z;
      assign tree[level+1][2*group+1] = {major, 1'b0};
    end
    for (genvar rest = 0; rest < IN_ROWS % 3; rest++) begin : g_rest
      assign tree[level+1][2*GROUPS+rest] = tree[level][3*GROUPS+rest];
    end
    if (OUT_ROWS < PLACED_ROWS) begin : g_unused
      assign tree[level+1][PLACED_ROWS-1:OUT_ROWS] = '0;
    end
  end

  // ACCUMULATE
  // The accumulator pair enters the last two levels.
  win_vec_t sum_r;
  win_vec_t carry_r;
  win_vec_t acc_sum_in;
  win_vec_t acc_carry_in;
  win_vec_t placed_sum;
  win_vec_t placed_carry;
  win_vec_t first_sum;
  logic [WIN_W-2:0] first_major;
  win_vec_t first_carry;
  logic [WIN_W-2:0] next_major;
  win_vec_t sum_nxt;
  win_vec_t carry_nxt;

  assign placed_sum = tree[TREE_DEPTH][0];
  assign placed_carry = tree[TREE_DEPTH][1];
  assign acc_sum_in = i_load ? '0 : sum_r;
  assign acc_carry_in = i_load ? '0 : carry_r;

  assign first_sum = placed_sum ^ placed_carry ^ acc_sum_in;
  assign first_major = (WIN_W - 1)'((placed_sum & placed_carry) | (placed_sum & acc_sum_in) |
      (placed_carry & acc_sum_in));
  assign first_carry = {first_major, 1'b0};
  assign sum_nxt = first_sum ^ first_carry ^ acc_carry_in;
  assign next_major = (WIN_W - 1)'((first_sum & first_carry) | (first_sum & acc_carry_in) |
      (first_carry & acc_carry_in));
  assign carry_nxt = {next_major, 1'b0};

  // ACCUMULATOR CLOCK
  // The clock runs in step 0 of a chain even with no products, because the pair
  // must load rather than hold the previous result.
  logic acc_en;
  logic acc_clk;

  assign acc_en = i_valid && (i_load || !i_gate_en || (|lane_active));

  mxu_clkgate u_acc_gate (
      .i_clk    (i_clk),
      .i_en     (acc_en),
      .i_test_en(i_scan_en),
      .o_gclk   (acc_clk)
  );

  always_ff @(posedge acc_clk) begin
    sum_r   <= sum_nxt;
    carry_r <= carry_nxt;
  end

  assign o_pe.sum   = sum_r;
  assign o_pe.carry = carry_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reference sum of the step from the decoded operands, kept beside the pair.
  win_vec_t step_exact;
  win_vec_t exact_r;
  logic exact_known_r;

  always_comb begin
    step_exact = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      win_vec_t multiplicand_lo;
      win_vec_t multiplicand_hi;
      win_vec_t multiplier_lo;
      win_vec_t multiplier_hi;
      multiplier_lo = win_vec_t'(i_b[lane].msb_lo) << 4;
      multiplier_hi = win_vec_t'(i_b[lane].msb_hi) << 4;
      for (int digit = 0; digit < DIGITS; digit++) begin
        booth_t lo_digit;
        booth_t hi_digit;
        lo_digit = i_b[lane].digit_lo[digit];
        hi_digit = i_b[lane].digit_hi[digit];
        multiplier_lo += (win_vec_t'(lo_digit.one) + (win_vec_t'(lo_digit.two) << 1)) <<
            (2 * digit);
        multiplier_lo -= win_vec_t'(lo_digit.neg) * (win_vec_t'(lo_digit.one) +
            (win_vec_t'(lo_digit.two) << 1)) << (2 * digit + 1);
        multiplier_hi += (win_vec_t'(hi_digit.one) + (win_vec_t'(hi_digit.two) << 1)) <<
            (2 * digit);
        multiplier_hi -= win_vec_t'(hi_digit.neg) * (win_vec_t'(hi_digit.one) +
            (win_vec_t'(hi_digit.two) << 1)) << (2 * digit + 1);
      end
      multiplicand_lo = {{(WIN_W - MUL_LO_W) {i_a[lane].mul_lo[MUL_LO_W-1]}}, i_a[lane].mul_lo};
      multiplicand_hi = {{(WIN_W - MUL_HI_W) {i_a[lane].mul_hi[MUL_HI_W-1]}}, i_a[lane].mul_hi};
      step_exact += (multiplicand_lo * multiplier_lo + multiplicand_hi * multiplier_hi) <<
          (4 * (i_a[lane].fp.q + i_b[lane].fp.q));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exact_known_r <= 1'b0;
    end else if (i_valid && i_load) begin
      exact_known_r <= 1'b1;
    end else if (i_scan_en && !i_valid) begin
      exact_known_r <= 1'b0;
    end
    if (i_valid) begin
      exact_r <= (i_load ? '0 : exact_r) + step_exact;
    end
  end

  a_pair_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      exact_known_r |-> sum_r + carry_r == exact_r);

  // In scan shift the pair loads its input every cycle, as in a step.
  a_scan_loads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_scan_en |=> sum_r == $past(
      sum_nxt
  ) && carry_r == $past(
      carry_nxt
  ));

  a_load_clocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_load |-> acc_en);

  a_idle_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid && !i_scan_en |=> sum_r == $past(
      sum_r
  ) && carry_r == $past(
      carry_r
  ));
`endif

endmodule
