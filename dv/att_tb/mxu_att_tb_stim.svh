typedef enum int {
  INJ_Q,
  INJ_K,
  INJ_V
} inject_e;

typedef enum int {
  FILL_RANDOM,
  FILL_ZERO,
  FILL_NAN
} fill_e;

// One FP8 byte placed after the random fill: Q row g element i, or K or V of token t
typedef struct {
  inject_e     kind;
  int unsigned index;
  int          element;
  logic [7:0]  value;
} inject_t;

// COMMAND STIMULUS
// Knobs of one command. build() places its descriptor, Q rows, block table and the K and V
// rows of its tokens in memory.
class mxu_att_tb_stim;
  int          g = 8;
  bit          d128 = 1'b1;
  bit          q_e5m2;
  bit          k_e5m2;
  bit          v_e5m2;
  bit          out_bf16;
  int          page_code;
  int          page_shift = -1;  // -1 picks one that keeps pages apart
  int unsigned start_token;
  int unsigned end_token = 16;
  int          stride = -1;  // -1 picks D bytes or a little more
  bit          fence;
  bit          wrap_bases;  // K and V bases near the top of the address space
  bit          bt_unaligned = 1'b1;  // bt_addr 4-aligned but not 64-aligned

  // values
  int          q_lo = -3;
  int          q_hi = 1;
  int          k_lo = -3;
  int          k_hi = 1;
  int          v_lo = -4;
  int          v_hi = 3;
  int          subnormal_pct;
  int          peak_pct = 15;  // tokens whose K is scaled up, so weights differ
  real         t_span = 6.0;  // spread of t over the command
  bit          auto_score_scale = 1'b1;
  fp32_t       score_scale = 32'h3F80_0000;
  bit          auto_out_scale = 1'b1;
  fp32_t       out_scale = 32'h3F80_0000;
  inject_t     injects[$];
  fill_e       fill = FILL_RANDOM;  // Q, K and V bytes
  logic [7:0]  v_fixed[$];  // V element d of every token, v_fixed[d mod size]
  bit          poison_masked;  // NaN rows for the masked tokens of the first and last block
  int          error_cause;  // descriptor made to fail this check
  string       label;

  // placed by build()
  addr_t       desc_addr;
  descriptor_t desc;

  function int d();
    return d128 ? 128 : 64;
  endfunction

  function string describe();
    if (label != "") return label;
    return $sformatf("G %0d D %0d %s/%s/%s %s page %0d tokens [%0d, %0d)", g, d(), FP8_NAME[q_e5m2],
                     FP8_NAME[k_e5m2], FP8_NAME[v_e5m2], out_bf16 ? "BF16" : "FP32",
                     16 << page_code, start_token, end_token);
  endfunction

  function addr_t token_row(addr_t base, logic [31:0] ppn, int unsigned t, int h);
    int n = 4 + page_code;
    return base + (addr_t'(ppn) << desc.cfg.page_shift) +
        addr_t'(t & ((1 << n) - 1)) * addr_t'(desc.token_stride) + addr_t'(h * ROW_BYTES);
  endfunction

  // Lays the command out from host_next upward and in the K and V areas of slot
  function void build(mxu_att_tb_mem mem, ref addr_t host_next, input int slot);
    int n = 4 + page_code;
    int tokens_per_page = 1 << n;
    int halves = d() / ROW_BYTES;
    int unsigned first_page = start_token >> n;
    int unsigned last_page = (end_token - 1) >> n;
    int unsigned pages = last_page - first_page + 1;
    int unsigned first_block = start_token >> 4;
    int unsigned last_block = (end_token - 1) >> 4;
    logic [31:0] ppn[int unsigned];
    bit used[int];
    logic [7:0] q[][];
    logic [7:0] k[][];
    logic [7:0] v[][];
    int k_peak[];
    real s_min = 1.0e30;
    real s_max = -1.0e30;
    real s_abs = 0.0;
    int shift;
    int step;
    int page_limit;
    addr_t bt_base;

    if (end_token <= start_token) begin
      pages = 1;
      last_page = first_page;
      last_block = first_block;
    end
    step = stride >= 0 ? stride : d() + ROW_BYTES * $urandom_range(1, 0);
    shift = page_shift >= 0 ? page_shift : ceil_log2(tokens_per_page * step) + $urandom_range(2, 0);
    if (shift < 6) shift = 6;

    // descriptor fields
    desc                 = '0;
    desc.cfg.g           = 4'(g);
    desc.cfg.d_code      = d128 ? D128_CODE : D64_CODE;
    desc.cfg.q_fmt       = {1'b0, q_e5m2};
    desc.cfg.k_fmt       = {1'b0, k_e5m2};
    desc.cfg.v_fmt       = {1'b0, v_e5m2};
    desc.cfg.out_bf16    = out_bf16;
    desc.cfg.page_code   = 3'(page_code);
    desc.cfg.page_shift  = 6'(shift);
    desc.cfg.fence       = fence;
    desc.start_token     = start_token;
    desc.end_token       = end_token;
    desc.token_stride    = step;

    host_next            = (host_next + 63) & ~addr_t'(63);
    desc_addr            = host_next;
    host_next += 64 * $urandom_range(3, 1);
    desc.q_addr = host_next;
    host_next += addr_t'(((g * d() + 63) / 64 + $urandom_range(2, 0)) * 64);
    desc.o_addr = host_next;
    host_next += addr_t'(((g * d() * 4 + 63) / 64 + $urandom_range(2, 1)) * 64);
    bt_base = host_next + (bt_unaligned ? addr_t'(4 * $urandom_range(15, 0)) : 0);
    desc.bt_addr = bt_base;
    host_next = bt_base + addr_t'(4 * (last_page + 1)) + 64;
    if (wrap_bases) begin
      desc.k_base = -addr_t'(64'h40_0000) + addr_t'($urandom_range(255, 0) * 64);
      desc.v_base = -addr_t'(64'h20_0000) - addr_t'($urandom_range(255, 0) * 64);
    end else begin
      desc.k_base = 64'h0000_0100_0000_0000 + (addr_t'(slot) << 32) +
          addr_t'($urandom_range(4095, 0) * 64);
      desc.v_base = 64'h0000_0200_0000_0000 + (addr_t'(slot) << 32) +
          addr_t'($urandom_range(4095, 0) * 64);
    end
    desc.score_scale = score_scale;
    desc.out_scale = out_scale;

    // block table: distinct scattered page numbers, neighbours in the same rows are garbage
    page_limit = shift >= 30 ? 0 : (1 << (30 - shift)) - 1;
    if (page_limit > 4095) page_limit = 4095;
    if (page_limit < int'(2 * pages)) page_limit = 2 * pages;
    for (int unsigned p = first_page; p <= last_page; p++) begin
      int pick;
      do pick = $urandom_range(page_limit, 0);
      while (used.exists(pick));
      used[pick] = 1'b1;
      ppn[p] = pick;
    end
    for (int e = -16; e < 0; e++) begin
      if (int'(first_page) + e >= 0) mem.write_word(bt_base + addr_t'(4 * (int'(first_page) + e)), $urandom);
    end
    for (int unsigned p = first_page; p <= last_page; p++) mem.write_word(bt_base + addr_t'(4 * p), ppn[p]);
    for (int e = 1; e <= 16; e++) mem.write_word(bt_base + addr_t'(4 * (last_page + e)), $urandom);

    // Q rows, each row with its own exponent offset
    q = new[g];
    foreach (q[r]) begin
      int offset = $urandom_range(2, 0) - 1;
      q[r] = new[d()];
      foreach (q[r][i]) q[r][i] = fp8_rand(q_e5m2, q_lo + offset, q_hi + offset, subnormal_pct);
    end

    // K and V rows of the tokens in range, a few tokens made louder
    k = new[end_token - start_token];
    v = new[end_token - start_token];
    k_peak = new[end_token - start_token];
    foreach (k[j]) begin
      int offset = ($urandom_range(99, 0) < peak_pct) ? 2 : -$urandom_range(1, 0);
      k[j] = new[d()];
      v[j] = new[d()];
      k_peak[j] = offset;
      foreach (k[j][i]) k[j][i] = fp8_rand(k_e5m2, k_lo + offset, k_hi + offset, subnormal_pct);
      foreach (v[j][i]) v[j][i] = fp8_rand(v_e5m2, v_lo, v_hi, subnormal_pct);
    end

    if (fill != FILL_RANDOM) begin
      logic [7:0] value = fill == FILL_ZERO ? 8'h00 : 8'h7F;
      foreach (q[r]) foreach (q[r][i]) q[r][i] = value;
      foreach (k[j]) foreach (k[j][i]) k[j][i] = value;
      foreach (v[j]) foreach (v[j][i]) v[j][i] = value;
    end
    if (v_fixed.size() > 0) foreach (v[j]) foreach (v[j][i]) v[j][i] = v_fixed[i%v_fixed.size()];

    foreach (injects[x]) begin
      inject_t in = injects[x];
      case (in.kind)
        INJ_Q: if (in.index < g) q[in.index][in.element] = in.value;
        INJ_K:
        if (in.index >= start_token && in.index < end_token) k[in.index-start_token][in.element] = in.value;
        default:
        if (in.index >= start_token && in.index < end_token) v[in.index-start_token][in.element] = in.value;
      endcase
    end

    for (int r = 0; r < g; r++) begin
      for (int i = 0; i < d(); i++) mem.write_byte(desc.q_addr + addr_t'(r * d() + i), q[r][i]);
    end
    foreach (k[j]) begin
      int unsigned t = start_token + j;
      for (int h = 0; h < halves; h++) begin
        row_data_t krow;
        row_data_t vrow;
        for (int i = 0; i < ROW_BYTES; i++) begin
          krow[8*i+:8] = k[j][h*ROW_BYTES+i];
          vrow[8*i+:8] = v[j][h*ROW_BYTES+i];
        end
        mem.write_row(token_row(desc.k_base, ppn[t>>n], t, h), krow);
        mem.write_row(token_row(desc.v_base, ppn[t>>n], t, h), vrow);
      end
    end

    // Masked tokens of the edge blocks are never read, whatever they hold.
    if (poison_masked) begin
      for (longint unsigned t = longint'(first_block) * 16; t < longint'(last_block) * 16 + 16; t++) begin
        if (t >= start_token && t < end_token) continue;
        if (!ppn.exists(int'(t >> n))) continue;
        for (int h = 0; h < halves; h++) begin
          mem.write_row(token_row(desc.k_base, ppn[t>>n], t, h), {64{8'h7F}});
          mem.write_row(token_row(desc.v_base, ppn[t>>n], t, h), {64{8'h7F}});
        end
      end
    end

    // Scale so that t spans a few units over the command.
    if (auto_score_scale) begin
      real scale;
      foreach (k[j]) begin
        for (int r = 0; r < g; r++) begin
          real s = 0.0;
          for (int i = 0; i < d(); i++) s += fp8_real(q[r][i], q_e5m2) * fp8_real(k[j][i], k_e5m2);
          if (s < s_min) s_min = s;
          if (s > s_max) s_max = s;
          if (s > s_abs) s_abs = s;
          if (-s > s_abs) s_abs = -s;
        end
      end
      if (s_max - s_min > 1.0e-30) scale = t_span / (s_max - s_min);
      else if (s_abs > 1.0e-30) scale = t_span / s_abs;
      else scale = 1.0;
      if (t_span < 8000.0 && scale * s_abs > 8000.0) scale = 8000.0 / s_abs;
      desc.score_scale = fp32_of(scale);
    end
    if (auto_out_scale) desc.out_scale = fp32_rand_scale(-3, 3);

    if (error_cause != 0) break_desc();
    mem.write_row(desc_addr, row_data_t'(desc));
    if (error_cause == int'(ERROR_DESC_ALIGN)) desc_addr += addr_t'(8 * $urandom_range(7, 1));
  endfunction

  // Makes exactly the check of error_cause fail, with every earlier check passing
  function void break_desc();
    case (error_cause)
      int'(ERROR_G): desc.cfg.g = $urandom_range(1, 0) != 0 ? 4'd0 : 4'(9 + $urandom_range(6, 0));
      int'(ERROR_D): desc.cfg.d_code = 2'(2 + $urandom_range(1, 0));
      int'(ERROR_FORMAT): begin
        case ($urandom_range(2, 0))
          0: desc.cfg.q_fmt = 2'(2 + $urandom_range(1, 0));
          1: desc.cfg.k_fmt = 2'(2 + $urandom_range(1, 0));
          default: desc.cfg.v_fmt = 2'(2 + $urandom_range(1, 0));
        endcase
      end
      int'(ERROR_PAGE): desc.cfg.page_code = 3'(5 + $urandom_range(2, 0));
      int'(ERROR_SHIFT): desc.cfg.page_shift = 6'($urandom_range(5, 0));
      int'(ERROR_RANGE): begin
        desc.end_token = desc.start_token;
        if (desc.start_token > 0 && $urandom_range(1, 0) != 0) desc.end_token = desc.start_token - 1;
      end
      int'(ERROR_ALIGN): begin
        case ($urandom_range(4, 0))
          0: desc.q_addr += 16;
          1: desc.o_addr += 32;
          2: desc.k_base += 4;
          3: desc.v_base += 8;
          default: desc.bt_addr += 2;
        endcase
      end
      int'(ERROR_STRIDE): desc.token_stride += 32;
      int'(ERROR_RESERVED): desc.cfg.reserved = 9'(1 << $urandom_range(8, 0));
      int'(ERROR_SCORE_SCALE): desc.score_scale = $urandom_range(1, 0) != 0 ? 32'h7F80_0000 : 32'hFFC0_0001;
      int'(ERROR_OUT_SCALE): begin
        case ($urandom_range(2, 0))
          0: desc.out_scale = 32'h7F00_0000;  // 2^127
          1: desc.out_scale = 32'hFE80_0000;  // -2^126
          default: desc.out_scale = 32'h7FC0_0000;
        endcase
      end
      default: ;
    endcase
  endfunction
endclass
