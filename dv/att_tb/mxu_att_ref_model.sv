// The file keeps the model's name while the package holds more than the model.
/* verilator lint_off DECLFILENAME */
package mxu_att_ref_pkg;
  import mxu_att_spec_pkg::*;

  localparam int FP32_MAN = 23;
  localparam int BF16_MAN = 7;
  localparam int P_FRAC = 16;  // fraction bits of a weight

  // Exact sums of l and O: LSB 2^-160, top near 2^95. Every exact term sits on the 2^-159
  // grid and a rescaled O_old or l_old below it keeps a sticky bit at 2^-160.
  localparam int FRAME_W = 256;
  localparam int FRAME_LSB = -160;
  typedef bit signed [FRAME_W-1:0] frame_t;

  // Exact score sums, LSB 2^-32 (smallest E5M2 product)
  localparam int SCORE_LSB = -32;
  typedef bit signed [127:0] score_acc_t;

  // EXP2 TABLE PRECISION
  localparam int EXP2_FRAC = 120;
  typedef bit [255:0] wide_t;

  typedef struct {
    bit [63:0]  addr;
    bit [511:0] data;
  } att_o_row_t;

  // MEMORY
  virtual class mxu_att_mem;
    /* verilator lint_off UNUSEDSIGNAL */
    pure virtual function bit [511:0] read_row(bit [63:0] addr);
    /* verilator lint_on UNUSEDSIGNAL */
  endclass

  class mxu_att_mem_image extends mxu_att_mem;
    bit [511:0] rows[bit [63:0]];

    virtual function bit [511:0] read_row(bit [63:0] addr);
      return rows.exists(addr) ? rows[addr] : '0;
    endfunction

    function void write_row(bit [63:0] addr, bit [511:0] data);
      rows[addr] = data;
    endfunction
  endclass

  // NUMBER HELPERS
  function automatic void fp8_decode(bit [7:0] value, bit e5m2, output bit bad, output bit neg,
                                     output int sig, output int lsb);
    bit [4:0] exponent;
    neg = value[7];
    bad = 0;
    if (e5m2) begin
      exponent = {value[6:2]};
      bad = exponent == 5'h1F;
      sig = exponent == 0 ? int'(value[1:0]) : int'({1'b1, value[1:0]});
      lsb = exponent == 0 ? -16 : int'(exponent) - 17;
    end else begin
      exponent = {1'b0, value[6:3]};
      bad = value[6:0] == 7'h7F;
      sig = exponent == 0 ? int'(value[2:0]) : int'({1'b1, value[2:0]});
      lsb = exponent == 0 ? -9 : int'(exponent) - 10;
    end
    if (bad) sig = 0;
  endfunction

  function automatic void fp32_decode(bit [31:0] value, output bit neg, output bit [23:0] sig,
                                      output int lsb);
    neg = value[31];
    sig = value[30:23] == 0 ? {1'b0, value[22:0]} : {1'b1, value[22:0]};
    lsb = value[30:23] == 0 ? -149 : int'(value[30:23]) - 150;
  endfunction

  // Rounds (-1)^neg x (mag + a fraction of an LSB when sticky) x 2^lsb to nearest even, with
  // 8 exponent bits and `man` fraction bits. The result sits in the low 9 + man bits. The
  // sticky bit needs at least one more bit of mag below the rounding position.
  function automatic bit [31:0] round_float(bit neg, bit [FRAME_W-1:0] mag, int lsb, bit sticky,
                                            int man);
    int msb, quantum, shift, biased;
    bit [FRAME_W-1:0] kept, below;
    bit round_bit, rest;
    bit [31:0] sign_bit;

    sign_bit = 32'(neg) << (8 + man);
    if (mag == 0) begin
      if (sticky) $fatal(1, "round_float: sticky without magnitude");
      return sign_bit;
    end
    msb = FRAME_W - 1;
    while (!mag[msb]) msb--;
    quantum = (msb + lsb > -126 ? msb + lsb : -126) - man;
    shift = quantum - lsb;

    if (shift <= 0) begin
      if (sticky) $fatal(1, "round_float: sticky bit at the rounding position");
      kept = mag << (-shift);
    end else if (shift > FRAME_W) begin
      kept = 0;
    end else begin
      kept = mag >> shift;
      below = mag & ~({FRAME_W{1'b1}} << (shift - 1));
      round_bit = mag[shift-1];
      rest = sticky || below != 0;
      if (round_bit && (rest || kept[0])) kept++;
    end

    if (kept >> (man + 1) != 0) begin
      kept >>= 1;
      quantum++;
    end
    biased = kept >> man != 0 ? quantum + man + 127 : 0;
    if (biased >= 255) return sign_bit | (32'hFF << man);
    return sign_bit | (32'(biased) << man) | (32'(kept) & ((32'd1 << man) - 1));
  endfunction

  function automatic frame_t frame_term(bit neg, longint unsigned sig, int lsb);
    frame_t term;
    if (lsb - FRAME_LSB < 1) $fatal(1, "frame_term: LSB 2^%0d below the exact grid", lsb);
    term = frame_t'(sig) <<< (lsb - FRAME_LSB);
    return neg ? -term : term;
  endfunction

  // An FP32 value times 2^-down on the frame, jammed to a sticky bit below 2^-159
  function automatic frame_t frame_scaled(bit [31:0] value, int down);
    bit neg, sticky;
    bit [23:0] sig;
    int lsb, drop;
    frame_t term;
    fp32_decode(value, neg, sig, lsb);
    lsb -= down;
    if (lsb - FRAME_LSB >= 1) return frame_term(neg, 64'(sig), lsb);
    drop = FRAME_LSB + 1 - lsb;
    if (drop >= 24) begin
      term = frame_t'(sig != 0);
    end else begin
      sticky = (sig & ~(24'hFFFFFF << drop)) != 0;
      term = ((frame_t'(sig) >>> drop) <<< 1) | frame_t'(sticky);
    end
    return neg ? -term : term;
  endfunction

  function automatic bit [31:0] round_frame(frame_t sum, int man);
    bit neg = sum < 0;
    return round_float(neg, neg ? -sum : sum, FRAME_LSB, 1'b0, man);
  endfunction

  function automatic bit [31:0] fp_multiply(bit [31:0] a, bit [31:0] b, int man);
    bit a_neg, b_neg;
    bit [23:0] a_sig, b_sig;
    int a_lsb, b_lsb;
    bit [47:0] product;
    fp32_decode(a, a_neg, a_sig, a_lsb);
    fp32_decode(b, b_neg, b_sig, b_lsb);
    product = 48'(a_sig) * 48'(b_sig);
    return round_float(a_neg ^ b_neg, FRAME_W'(product), a_lsb + b_lsb, 1'b0, man);
  endfunction

  // a / b for finite a and b from a quotient of at least 26 bits and its remainder
  function automatic bit [31:0] fp_divide(bit [31:0] a, bit [31:0] b);
    bit a_neg, b_neg;
    bit [23:0] a_sig, b_sig;
    int a_lsb, b_lsb;
    bit [63:0] dividend, quotient;
    fp32_decode(a, a_neg, a_sig, a_lsb);
    fp32_decode(b, b_neg, b_sig, b_lsb);
    if (b_sig == 0) return a_sig == 0 ? FP32_NAN : {a_neg ^ b_neg, 8'hFF, 23'b0};
    if (a_sig == 0) return {a_neg ^ b_neg, 31'b0};
    while (!a_sig[23]) begin
      a_sig <<= 1;
      a_lsb--;
    end
    while (!b_sig[23]) begin
      b_sig <<= 1;
      b_lsb--;
    end
    dividend = 64'(a_sig) << 26;
    quotient = dividend / 64'(b_sig);
    return round_float(a_neg ^ b_neg, FRAME_W'(quotient), a_lsb - b_lsb - 26,
                       dividend % 64'(b_sig) != 0, FP32_MAN);
  endfunction

  // EXP2 TABLE BOUNDS
  function automatic wide_t isqrt(wide_t value, bit up);
    wide_t root = 0, remainder = value, step = wide_t'(1) << (FRAME_W - 2);
    while (step > remainder) step >>= 2;
    while (step != 0) begin
      if (remainder >= root + step) begin
        remainder -= root + step;
        root = (root >> 1) + step;
      end else begin
        root >>= 1;
      end
      step >>= 2;
    end
    return up && root * root != value ? root + 1 : root;
  endfunction

  class mxu_att_ref_model;
    mxu_att_mem      mem;
    int unsigned     exp2_table[1024];

    // REPORT
    descriptor_t     desc;
    /* verilator lint_off UNUSEDSIGNAL */
    done_status_e    status;  // read only through the model's handle
    /* verilator lint_on UNUSEDSIGNAL */
    error_cause_e    cause;
    bit       [ 2:0] flags;

    // RESULTS
    att_o_row_t      o_rows[$];
    bit              reads[bit [63:0]];  // every row the command may read
    bit       [31:0] l_bits[LARGEST_G];
    bit       [31:0] r_bits[LARGEST_G];
    bit              range_row[LARGEST_G];

    // COMMAND STATE
    protected int        rows_g;
    protected int        depth;
    protected int        m[LARGEST_G];
    protected bit        q_nan[LARGEST_G];
    protected bit        k_nan;
    protected bit        elem_nan[LARGEST_D];
    protected int        q_sig[LARGEST_G][LARGEST_D];
    protected int        q_lsb[LARGEST_G][LARGEST_D];
    protected bit [31:0] o_bits[LARGEST_G][LARGEST_D];

    function new(mxu_att_mem memory);
      mem = memory;
      build_exp2_table();
    endfunction

    // T[r] = RNE(2^16 x 2^(-r/1024)) from lower and upper bounds of the product of
    // 2^(-2^-i), each a chain of square roots of 1/2. Equal roundings of both bounds prove
    // the entry.
    protected function void build_exp2_table();
      wide_t one = wide_t'(1) << EXP2_FRAC;
      wide_t root_lo[11], root_hi[11];
      wide_t lo, hi, entry_lo, entry_hi;
      root_lo[0] = one >> 1;
      root_hi[0] = one >> 1;
      for (int i = 1; i <= 10; i++) begin
        root_lo[i] = isqrt(root_lo[i-1] << EXP2_FRAC, 1'b0);
        root_hi[i] = isqrt(root_hi[i-1] << EXP2_FRAC, 1'b1);
      end
      for (int r = 0; r < 1024; r++) begin
        lo = one;
        hi = one;
        for (int k = 0; k < 10; k++) begin
          if (r[k]) begin
            lo = (lo * root_lo[10-k]) >> EXP2_FRAC;
            hi = (hi * root_hi[10-k] + one - 1) >> EXP2_FRAC;
          end
        end
        entry_lo = ((lo << 16) + (one >> 1)) >> EXP2_FRAC;
        entry_hi = ((hi << 16) + (one >> 1)) >> EXP2_FRAC;
        if (entry_lo != entry_hi) $fatal(1, "exp2 table: entry %0d not decided", r);
        exp2_table[r] = 32'(entry_lo);
      end
    endfunction

    protected function bit [511:0] read(bit [63:0] addr);
      reads[addr] = 1'b1;
      return mem.read_row(addr);
    endfunction

    // DESCRIPTOR CHECK
    function error_cause_e check(bit [63:0] desc_addr, descriptor_t d);
      if (desc_addr != {desc_addr[63:6], 6'b0}) return ERROR_DESC_ALIGN;
      if (d.cfg.g == 0 || int'(d.cfg.g) > LARGEST_G) return ERROR_G;
      if (d.cfg.d_code > D128_CODE) return ERROR_D;
      if (d.cfg.q_fmt > E5M2_CODE || d.cfg.k_fmt > E5M2_CODE || d.cfg.v_fmt > E5M2_CODE)
        return ERROR_FORMAT;
      if (d.cfg.page_code > LARGEST_PAGE_CODE) return ERROR_PAGE;
      if (d.cfg.page_shift < SMALLEST_PAGE_SHIFT) return ERROR_SHIFT;
      if (d.end_token <= d.start_token) return ERROR_RANGE;
      if ((d.q_addr[5:0] | d.o_addr[5:0] | d.k_base[5:0] | d.v_base[5:0]) != 0 ||
          d.bt_addr[1:0] != 0)
        return ERROR_ALIGN;
      if (d.token_stride[5:0] != 0) return ERROR_STRIDE;
      if (d.cfg.reserved != 0) return ERROR_RESERVED;
      if (d.score_scale[30:23] == 8'hFF) return ERROR_SCORE_SCALE;
      if (d.out_scale[30:23] >= 8'd253) return ERROR_OUT_SCALE;
      return ERROR_NONE;
    endfunction

    // COMMAND
    function void run(bit [63:0] desc_addr);
      run_fields(desc_addr, desc_addr[5:0] == 0 ? descriptor_t'(mem.read_row(desc_addr)) : '0);
    endfunction

    // The same with the descriptor's fields given, the row at desc_addr still counts as read
    function void run_fields(bit [63:0] desc_addr, descriptor_t fields);
      o_rows.delete();
      reads.delete();
      flags = '0;
      desc = fields;
      foreach (range_row[g]) begin
        range_row[g] = 0;
        l_bits[g] = 0;
        r_bits[g] = 0;
      end
      if (desc_addr[5:0] == 0) reads[desc_addr] = 1'b1;
      cause = check(desc_addr, desc);
      if (cause != ERROR_NONE) begin
        status = DONE_ERROR;
        return;
      end
      status = DONE_OK;
      rows_g = int'(desc.cfg.g);
      depth = desc.cfg.d_code == D128_CODE ? 128 : 64;
      load_q();
      k_nan = 0;
      foreach (elem_nan[d]) elem_nan[d] = 0;
      for (bit [31:0] block = desc.start_token >> 4; block <= (desc.end_token - 1) >> 4; block++)
        run_block(block, block == desc.start_token >> 4);
      finish();
    endfunction

    protected function void load_q();
      bit [511:0] row;
      bit bad, neg;
      foreach (q_nan[g]) q_nan[g] = 0;
      for (int g = 0; g < rows_g; g++) begin
        for (int i = 0; i < depth; i++) begin
          if (i % ROW_BYTES == 0) row = read(desc.q_addr + 64'(g * depth + i));
          fp8_decode(row[8*(i%ROW_BYTES)+:8], desc.cfg.q_fmt == E5M2_CODE, bad, neg, q_sig[g][i],
                     q_lsb[g][i]);
          if (neg) q_sig[g][i] = -q_sig[g][i];
          q_nan[g] |= bad;
        end
      end
    endfunction

    protected function bit [63:0] token_offset(bit [31:0] token);
      int        page_bits = 4 + int'(desc.cfg.page_code);
      bit [63:0] entry = desc.bt_addr + (64'(token >> page_bits) << 2);
      bit [31:0] page;
      page = read({entry[63:6], 6'b0})[8*entry[5:0]+:32];
      return (64'(page) << desc.cfg.page_shift) +
             (64'(token) & ((64'd1 << page_bits) - 1)) * 64'(desc.token_stride);
    endfunction

    protected function void run_block(bit [31:0] block, bit first);
      bit         mask[16];
      int         k_sig[16][LARGEST_D], k_lsb[16][LARGEST_D];
      int         v_sig[16][LARGEST_D], v_lsb[16][LARGEST_D];
      bit [511:0] row;
      bit [63:0]  offset;
      bit [31:0]  token;
      bit         bad, neg;
      bit [31:0]  t_bits[16];
      int         p[16];

      // K AND V ROWS
      for (int j = 0; j < 16; j++) begin
        token = (block << 4) | 32'(j);
        mask[j] = token >= desc.start_token && token < desc.end_token;
        if (!mask[j]) continue;
        offset = token_offset(token);
        for (int h = 0; h < depth / ROW_BYTES; h++) begin
          row = read(desc.k_base + offset + 64'(ROW_BYTES * h));
          for (int b = 0; b < ROW_BYTES; b++) begin
            fp8_decode(row[8*b+:8], desc.cfg.k_fmt == E5M2_CODE, bad, neg,
                       k_sig[j][ROW_BYTES*h+b], k_lsb[j][ROW_BYTES*h+b]);
            if (neg) k_sig[j][ROW_BYTES*h+b] *= -1;
            k_nan |= bad;
          end
          row = read(desc.v_base + offset + 64'(ROW_BYTES * h));
          for (int b = 0; b < ROW_BYTES; b++) begin
            fp8_decode(row[8*b+:8], desc.cfg.v_fmt == E5M2_CODE, bad, neg,
                       v_sig[j][ROW_BYTES*h+b], v_lsb[j][ROW_BYTES*h+b]);
            if (neg) v_sig[j][ROW_BYTES*h+b] *= -1;
            elem_nan[ROW_BYTES*h+b] |= bad;
          end
        end
      end

      for (int g = 0; g < rows_g; g++) begin
        int block_max, m_new, rescale;
        frame_t sum;

        // SCORES
        for (int j = 0; j < 16; j++) begin
          score_acc_t acc = 0, magnitude;
          bit [31:0] s;
          if (!mask[j]) continue;
          for (int i = 0; i < depth; i++)
            acc += score_acc_t'(longint'(q_sig[g][i] * k_sig[j][i])) <<<
                   (q_lsb[g][i] + k_lsb[j][i] - SCORE_LSB);
          magnitude = acc < 0 ? -acc : acc;
          s = round_float(acc < 0, FRAME_W'(magnitude), SCORE_LSB, 1'b0, FP32_MAN);
          t_bits[j] = fp_multiply(s, desc.score_scale, FP32_MAN);
          if (t_bits[j][30:23] >= 8'd142) range_row[g] = 1;
        end
        if (range_row[g]) continue;

        // WEIGHTS
        block_max = -(1 << 30);
        for (int j = 0; j < 16; j++)
          if (mask[j] && ceiling(t_bits[j]) > block_max) block_max = ceiling(t_bits[j]);
        m_new = first || block_max > m[g] ? block_max : m[g];
        rescale = first ? 0 : m_new - m[g];
        m[g] = m_new;
        for (int j = 0; j < 16; j++) begin
          p[j] = mask[j] ? weight(m_new * 1024 - grid(t_bits[j])) : 0;
        end

        // SUM AND ACCUMULATORS
        if (first) l_bits[g] = 0;
        sum = frame_scaled(l_bits[g], rescale);
        for (int j = 0; j < 16; j++) sum += frame_term(1'b0, longint'(p[j]), -P_FRAC);
        l_bits[g] = round_frame(sum, FP32_MAN);
        for (int d = 0; d < depth; d++) begin
          sum = first ? 0 : frame_scaled(o_bits[g][d], rescale);
          for (int j = 0; j < 16; j++) begin
            int magnitude = v_sig[j][d] < 0 ? -v_sig[j][d] : v_sig[j][d];
            if (!mask[j] || magnitude == 0) continue;
            sum += frame_term(v_sig[j][d] < 0, longint'(p[j]) * longint'(magnitude),
                              v_lsb[j][d] - P_FRAC);
          end
          o_bits[g][d] = round_frame(sum, FP32_MAN);
        end
      end
    endfunction

    // ceil(t) for a finite |t| < 2^15
    protected function int ceiling(bit [31:0] t);
      bit neg;
      bit [23:0] sig;
      int lsb;
      frame_t value;
      fp32_decode(t, neg, sig, lsb);
      value = frame_term(neg, 64'(sig), lsb);
      return -int'((-value) >>> -FRAME_LSB);
    endfunction

    // t rounded to the 2^-10 grid, ties to even, in units of 2^-10
    protected function int grid(bit [31:0] t);
      bit neg;
      bit [23:0] sig;
      int lsb;
      frame_t value, units, rest, half;
      fp32_decode(t, neg, sig, lsb);
      value = frame_term(neg, 64'(sig), lsb);
      units = value >>> (-FRAME_LSB - 10);
      rest = value - (units <<< (-FRAME_LSB - 10));
      half = frame_t'(1) <<< (-FRAME_LSB - 11);
      if (rest > half || (rest == half && units[0])) units++;
      return int'(units);
    endfunction

    // p = RNE(T[r] / 2^n) for -x = n + r/1024
    protected function int weight(int minus_x);
      int n = minus_x >> 10;
      int unsigned entry = exp2_table[minus_x & 1023];
      int unsigned kept;
      if (n >= 17) return 0;
      if (n == 0) return int'(entry);
      kept = entry >> n;
      if (entry[n-1] && ((entry & ((32'd1 << (n - 1)) - 1)) != 0 || kept[0])) kept++;
      return int'(kept);
    endfunction

    // NORMALIZE, FORMAT AND WRITE
    protected function void finish();
      int        bytes_per = desc.cfg.out_bf16 ? 2 : 4;
      int        man = desc.cfg.out_bf16 ? BF16_MAN : FP32_MAN;
      bit [31:0] nan = desc.cfg.out_bf16 ? 32'(BF16_NAN) : FP32_NAN;
      bit [31:0] value;
      bit [7:0]  image[];
      int        offset;
      bit [511:0] data;

      image = new[rows_g * depth * bytes_per];
      for (int g = 0; g < rows_g; g++) begin
        flags[INVALID_BIT] |= q_nan[g];
        flags[RANGE_BIT] |= range_row[g];
        if (!range_row[g]) r_bits[g] = fp_divide(desc.out_scale, l_bits[g]);
        else l_bits[g] = 0;
        for (int d = 0; d < depth; d++) begin
          if (q_nan[g] || range_row[g] || k_nan || elem_nan[d]) begin
            value = nan;
          end else begin
            value = fp_multiply(o_bits[g][d], r_bits[g], man);
            if (value[8+man-1-:8] == 8'hFF) flags[OVERFLOW_BIT] = 1;
          end
          offset = (g * depth + d) * bytes_per;
          for (int b = 0; b < bytes_per; b++) image[offset+b] = value[8*b+:8];
        end
      end
      flags[INVALID_BIT] |= k_nan;
      for (int d = 0; d < depth; d++) flags[INVALID_BIT] |= elem_nan[d];

      for (int i = 0; i < image.size() / ROW_BYTES; i++) begin
        for (int b = 0; b < ROW_BYTES; b++) data[8*b+:8] = image[ROW_BYTES*i+b];
        o_rows.push_back('{addr: desc.o_addr + 64'(ROW_BYTES * i), data: data});
      end
    endfunction

  endclass

endpackage
