package mxu_dp_model_pkg;
  import mxu_pkg::*;

  typedef logic signed [WIN_W-1:0] win_t;

  // FP8 VALUES
  // value = (-1)^sign * sig * 2^scale, with exp the biased exponent (1 for subnormals)
  typedef struct {
    bit nan;
    bit infinity;
    bit zero;
    bit sign;
    int sig;
    int exp;
    int scale;
  } fp8_t;

  // Methods of a class are compiled once, where package functions would be
  // expanded at every call.
  class dp_model;


    static function automatic fp8_t fp8_decode(logic [7:0] x, fmt_e fmt);
      fp8_t v;
      int   exp_bits;
      int   man_bits;
      int   bias;
      int   exp_field;
      int   man_field;

      exp_bits = (fmt == FMT_E5M2) ? 5 : 4;
      man_bits = 7 - exp_bits;
      bias = (1 << (exp_bits - 1)) - 1;
      exp_field = int'(x[6:0]) >> man_bits;
      man_field = int'(x) & ((1 << man_bits) - 1);

      v.sign = x[7];
      v.nan = 0;
      v.infinity = 0;
      if (fmt == FMT_E5M2 && exp_field == 31) begin
        v.infinity = man_field == 0;
        v.nan = man_field != 0;
      end
      if (fmt == FMT_E4M3 && exp_field == 15 && man_field == 7) begin
        v.nan = 1;
      end
      v.zero  = exp_field == 0 && man_field == 0;
      v.exp   = (exp_field == 0) ? 1 : exp_field;
      v.sig   = (exp_field == 0) ? man_field : ((1 << man_bits) | man_field);
      v.scale = v.exp - bias - man_bits;
      return v;
    endfunction

    // window LSB exponent
    static function automatic int window_lsb(fmt_e fmt);
      return (fmt == FMT_E5M2) ? -32 : -18;
    endfunction

    static function automatic win_t fp_product(logic [7:0] a, logic [7:0] b, fmt_e fmt);
      fp8_t va;
      fp8_t vb;
      win_t magnitude;
      va = dp_model::fp8_decode(a, fmt);
      vb = dp_model::fp8_decode(b, fmt);
      if (va.nan || va.infinity || vb.nan || vb.infinity) begin
        return '0;
      end
      magnitude = win_t'(va.sig * vb.sig) <<< (va.scale + vb.scale - dp_model::window_lsb(fmt));
      return (va.sign ^ vb.sign) ? -magnitude : magnitude;
    endfunction

    // INTEGER ELEMENTS
    static function automatic longint int_element(row_data_t row, int k, fmt_e fmt, bit is_signed);
      logic [7:0] x;
      if (fmt == FMT_INT4) begin
        x = {4'd0, row[4*k+:4]};
        return (is_signed && x[3]) ? longint'(x) - 16 : longint'(x);
      end
      x = row[8*k+:8];
      return (is_signed && x[7]) ? longint'(x) - 256 : longint'(x);
    endfunction

    // DOT PRODUCTS OVER THE FIRST k_bytes BYTES
    static function automatic win_t dot(row_data_t a, row_data_t b, int k_bytes, fmt_e fmt,
                                        bit a_signed, bit b_signed);
      win_t total;
      total = '0;
      if (fmt == FMT_INT8 || fmt == FMT_INT4) begin
        int elements;
        elements = (fmt == FMT_INT4) ? 2 * k_bytes : k_bytes;
        for (int k = 0; k < elements; k++) begin
          total += win_t'(dp_model::int_element(a, k, fmt, a_signed) *
                          dp_model::int_element(b, k, fmt, b_signed));
        end
      end else begin
        for (int k = 0; k < k_bytes; k++) begin
          total += dp_model::fp_product(a[8*k+:8], b[8*k+:8], fmt);
        end
      end
      return total;
    endfunction

    // SIDE DATA OF ONE FP OP
    static function automatic fp_side_t side(row_data_t a, row_data_t b, int k_bytes, fmt_e fmt);
      fp_side_t s;
      s = '0;
      s.all_neg_zero = 1'b1;
      for (int k = 0; k < k_bytes; k++) begin
        fp8_t va;
        fp8_t vb;
        bit   special;
        bit   product_zero;
        va = dp_model::fp8_decode(a[8*k+:8], fmt);
        vb = dp_model::fp8_decode(b[8*k+:8], fmt);
        special = va.nan || va.infinity || vb.nan || vb.infinity;
        product_zero = (va.zero || vb.zero) && !special;
        if (va.nan || vb.nan) s.nan_in = 1'b1;
        if ((va.infinity && vb.zero) || (va.zero && vb.infinity)) s.invalid = 1'b1;
        if (!va.nan && !vb.nan && (va.infinity || vb.infinity) && !va.zero && !vb.zero) begin
          if (va.sign ^ vb.sign) s.neg_inf = 1'b1;
          else s.pos_inf = 1'b1;
        end
        if (!(product_zero && (va.sign ^ vb.sign))) s.all_neg_zero = 1'b0;
        if (!special && !va.zero && !vb.zero && va.exp + vb.exp > int'(s.max_exp)) begin
          s.max_exp = EXP_SUM_W'(va.exp + vb.exp);
        end
      end
      return s;
    endfunction

  endclass

endpackage
