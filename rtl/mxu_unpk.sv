// Operand decode for the dot-product array, combinational in the cycle after the tile read.
module mxu_unpk
  import mxu_pkg::*;
  import mxu_dp_pkg::*;
// The size parameters take their defaults from package constants of the same name.
/* verilator lint_off VARHIDDEN */
#(
    parameter int ROWS  = mxu_pkg::ROWS,
    parameter int COLS  = mxu_pkg::COLS,
    parameter int LANES = mxu_pkg::LANES
) (
    /* verilator lint_on VARHIDDEN */
    // Only the step, format, signedness and chain fields are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input arr_ctl_t                         i_arr_ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [ROWS-1:0][LANES*8-1:0] i_a_slice,
    input logic     [ROWS-1:0][LANES*8-1:0] i_b_slice,

    output pe_ctl_t            o_pe_ctl,  // step controls of the next array step
    output a_opnd_t [ROWS-1:0] o_a_opnd,
    output b_opnd_t [COLS-1:0] o_b_opnd
);

  typedef struct packed {
    fp_class_t  cls;
    logic [7:0] operand;  // +-(m << f), zero for NaN and infinity
  } fp_decode_t;

  // FP8 SPLIT
  function automatic fp_decode_t fp_decode(logic [7:0] x, fmt_e fmt);
    fp_decode_t                dec;
    logic       [FP_EXP_W-1:0] exp_field;
    logic       [         2:0] mant;
    logic       [         3:0] sig;
    logic       [FP_EXP_W-1:0] exp_eff;
    logic       [FP_EXP_W-1:0] exp_less_one;
    logic       [         6:0] magnitude;

    dec = '0;
    dec.cls.sign = x[7];
    if (fmt == FMT_E5M2) begin
      exp_field = x[6:2];
      mant = {1'b0, x[1:0]};
      dec.cls.infinity = (exp_field == 5'd31) && (mant == 3'd0);
      dec.cls.nan = (exp_field == 5'd31) && (mant != 3'd0);
      sig = {1'b0, exp_field != 5'd0, x[1:0]};
    end else begin
      exp_field = {1'b0, x[6:3]};
      mant = x[2:0];
      dec.cls.nan = (exp_field == 5'd15) && (mant == 3'd7);
      sig = {exp_field != 5'd0, x[2:0]};
    end
    dec.cls.zero = (exp_field == 5'd0) && (mant == 3'd0);

    exp_eff = (exp_field == 5'd0) ? 5'd1 : exp_field;
    exp_less_one = exp_eff - 5'd1;
    dec.cls.exp = exp_eff;
    dec.cls.q = exp_less_one[FP_EXP_W-1:2];

    magnitude = 7'(sig) << exp_less_one[1:0];
    if (dec.cls.nan || dec.cls.infinity) begin
      magnitude = '0;
    end
    dec.operand = x[7] ? -{1'b0, magnitude} : {1'b0, magnitude};
    return dec;
  endfunction

  function automatic booth_t booth_encode(logic upper, logic middle, logic lower);
    booth_t digit;
    digit.one = middle ^ lower;
    digit.two = (upper && !middle && !lower) || (!upper && middle && lower);
    digit.neg = upper && !(middle && lower);
    return digit;
  endfunction

  // 9-bit value of a byte operand, INT8 or FP8
  function automatic logic [MUL_LO_W-1:0] byte_value(logic [7:0] x, fmt_e fmt, logic is_signed,
                                                     logic [7:0] fp_operand);
    if (fmt == FMT_INT8) begin
      return {is_signed && x[7], x};
    end
    return {fp_operand[7], fp_operand};
  endfunction

  // A LANE
  function automatic a_lane_t a_lane(logic [7:0] x, fmt_e fmt, logic is_signed);
    a_lane_t                   lane;
    fp_decode_t                dec;
    logic       [MUL_LO_W-1:0] value;
    logic                      lo_ext;
    logic                      hi_ext;

    lane  = '0;
    dec   = fp_decode(x, fmt);
    value = byte_value(x, fmt, is_signed, dec.operand);
    if (fmt == FMT_INT4) begin
      lo_ext = is_signed && x[3];
      hi_ext = is_signed && x[7];
      lane.mul_lo = {{(MUL_LO_W - 4) {lo_ext}}, x[3:0]};
      lane.mul_hi = {{(MUL_HI_W - 4) {hi_ext}}, x[7:4]};
      lane.nz_lo = x[3:0] != 4'd0;
      lane.nz_hi = x[7:4] != 4'd0;
    end else begin
      lane.mul_lo = value;
      lane.mul_hi = {value, 4'd0};
      lane.nz_lo  = value != '0;
      lane.nz_hi  = value != '0;
    end
    if (fmt == FMT_E4M3 || fmt == FMT_E5M2) begin
      lane.fp = dec.cls;
    end
    return lane;
  endfunction

  // B LANE
  function automatic b_lane_t b_lane(logic [7:0] x, fmt_e fmt, logic is_signed);
    b_lane_t                   lane;
    fp_decode_t                dec;
    logic       [MUL_LO_W-1:0] value;

    lane  = '0;
    dec   = fp_decode(x, fmt);
    value = byte_value(x, fmt, is_signed, dec.operand);
    if (fmt == FMT_INT4) begin
      lane.digit_lo[0] = booth_encode(x[1], x[0], 1'b0);
      lane.digit_lo[1] = booth_encode(x[3], x[2], x[1]);
      lane.digit_hi[0] = booth_encode(x[5], x[4], 1'b0);
      lane.digit_hi[1] = booth_encode(x[7], x[6], x[5]);
      lane.msb_lo = !is_signed && x[3];
      lane.msb_hi = !is_signed && x[7];
      lane.nz_lo = x[3:0] != 4'd0;
      lane.nz_hi = x[7:4] != 4'd0;
    end else begin
      lane.digit_lo[0] = booth_encode(value[1], value[0], 1'b0);
      lane.digit_lo[1] = booth_encode(value[3], value[2], value[1]);
      lane.digit_hi[0] = booth_encode(value[5], value[4], value[3]);
      lane.digit_hi[1] = booth_encode(value[7], value[6], value[5]);
      lane.msb_hi = value[7] && !value[8];
      lane.nz_lo = value != '0;
      lane.nz_hi = value != '0;
    end
    if (fmt == FMT_E4M3 || fmt == FMT_E5M2) begin
      lane.fp = dec.cls;
    end
    return lane;
  endfunction

  // DECODE
  logic array_step;

  // Store slices belong to the store buffer, so they never reach the array.
  assign array_step = i_arr_ctl.valid && !i_arr_ctl.store;

  always_comb begin
    o_a_opnd = '0;
    o_b_opnd = '0;
    for (int row = 0; row < ROWS; row++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        o_a_opnd[row][lane] = a_lane(i_a_slice[row][8*lane+:8], i_arr_ctl.fmt, i_arr_ctl.a_signed);
      end
    end
    for (int col = 0; col < COLS; col++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        o_b_opnd[col][lane] = b_lane(i_b_slice[col][8*lane+:8], i_arr_ctl.fmt, i_arr_ctl.b_signed);
      end
    end
  end

  // STEP CONTROL
  assign o_pe_ctl.valid = array_step;
  assign o_pe_ctl.load  = array_step && i_arr_ctl.chain_start && i_arr_ctl.step == '0;
  assign o_pe_ctl.fp    = array_step && i_arr_ctl.fmt inside {FMT_E4M3, FMT_E5M2};

  // ASSERTIONS
  // The unit has no clock, so its checks are immediate and apply to array steps only.
`ifndef SYNTHESIS
  if (COLS > ROWS) begin : g_cols_check
    $error("mxu_unpk: B tile has ROWS rows, so COLS must not exceed ROWS");
  end

  always_comb begin
    if (array_step) begin
      for (int col = 0; col < COLS; col++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          a_digit_onehot :
          assert (!(o_b_opnd[col][lane].digit_lo[0].one && o_b_opnd[col][lane].digit_lo[0].two) &&
                  !(o_b_opnd[col][lane].digit_lo[1].one && o_b_opnd[col][lane].digit_lo[1].two) &&
                  !(o_b_opnd[col][lane].digit_hi[0].one && o_b_opnd[col][lane].digit_hi[0].two) &&
                  !(o_b_opnd[col][lane].digit_hi[1].one && o_b_opnd[col][lane].digit_hi[1].two));

          a_msb_unsigned_only :
          assert (!(o_b_opnd[col][lane].msb_lo || o_b_opnd[col][lane].msb_hi) ||
                  (!i_arr_ctl.b_signed && i_arr_ctl.fmt inside {FMT_INT8, FMT_INT4}));
        end
      end
    end
  end
`endif

endmodule
