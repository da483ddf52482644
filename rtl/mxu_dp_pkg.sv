// Operand encoding between the unpack stage and the dot-product array.
package mxu_dp_pkg;

  // MULTIPLICANDS
  // A lane carries two multiplicands. INT8 and FP8 use the operand and the operand
  // times 16, so the upper Booth group needs no shift of its own. INT4 uses the
  // low and the high element.
  localparam int MUL_LO_W = 9;
  localparam int MUL_HI_W = 13;
  localparam int SEL_LO_W = MUL_LO_W + 1;  // multiplicand or twice it
  localparam int SEL_HI_W = MUL_HI_W + 1;
  localparam int DIGITS = 2;  // Booth digits per group

  // LANE CARRY-SAVE PAIR
  // The pair of one lane sums to the lane value plus LANE_BIAS, exactly.
  localparam int LANE_W = 18;
  localparam logic [LANE_W-1:0] LANE_BIAS = 18'h2_0000;

  // FP8 FIELDS
  localparam int FP_EXP_W = 5;  // effective biased exponent, subnormals use 1
  localparam int FP_Q_W = 3;  // coarse exponent, e - 1 = 4q + f
  localparam int OFFSET_W = FP_Q_W + 1;  // qa + qb

  typedef struct packed {
    logic neg;
    logic two;
    logic one;
  } booth_t;

  typedef struct packed {
    logic                sign;
    logic [FP_EXP_W-1:0] exp;
    logic [FP_Q_W-1:0]   q;
    logic                zero;
    logic                nan;
    logic                infinity;
  } fp_class_t;

  // A ROW, ONE LANE
  typedef struct packed {
    logic [MUL_HI_W-1:0] mul_hi;
    logic [MUL_LO_W-1:0] mul_lo;
    logic                nz_hi;   // an element of the high group is nonzero
    logic                nz_lo;
    fp_class_t           fp;
  } a_lane_t;

  // B ROW, ONE LANE
  // msb_lo and msb_hi add the multiplicand 16 times for an unsigned top bit,
  // so the third digit of a group is never negative.
  typedef struct packed {
    booth_t [DIGITS-1:0] digit_hi;
    booth_t [DIGITS-1:0] digit_lo;
    logic                msb_hi;
    logic                msb_lo;
    logic                nz_hi;
    logic                nz_lo;
    fp_class_t           fp;
  } b_lane_t;

  // STEP CONTROL OF ONE PE ROW
  typedef struct packed {
    logic valid;  // array step
    logic load;   // step 0 of a chain
    logic fp;
  } pe_ctl_t;

  // CARRY-SAVE TREE SIZE
  // Rows left after a number of 3:2 levels, and the levels that bring rows down to two.
  function automatic int tree_rows(int rows, int level);
    int count;
    count = rows;
    for (int step = 0; step < level; step++) begin
      count = (count / 3) * 2 + count % 3;
    end
    return count;
  endfunction

  function automatic int tree_depth(int rows);
    int depth;
    depth = 0;
    while (tree_rows(
        rows, depth
    ) > 2) begin
      depth++;
    end
    return depth;
  endfunction

  typedef a_lane_t [mxu_pkg::LANES-1:0] a_opnd_t;
  typedef b_lane_t [mxu_pkg::LANES-1:0] b_opnd_t;

endpackage
