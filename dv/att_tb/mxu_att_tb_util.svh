// FORMAT HELPERS
localparam int FP8_BIAS[2] = '{7, 15};
localparam int FP8_MAN_W[2] = '{3, 2};
localparam string FP8_NAME[2] = '{"E4M3", "E5M2"};
localparam string STATUS_NAME[4] = '{"OK", "ERROR", "FAULT", "ABORTED"};
localparam string STREAM_NAME[8] = '{"DESC", "Q", "BT", "K", "V", "O", "?6", "?7"};

// FP8 byte from sign, biased exponent and mantissa
function automatic logic [7:0] fp8_pack(bit e5m2, bit sign, int exponent, int mantissa);
  if (e5m2) return {sign, 5'(exponent), 2'(mantissa)};
  return {sign, 4'(exponent), 3'(mantissa)};
endfunction

function automatic bit fp8_special(logic [7:0] b, bit e5m2);
  if (e5m2) return b[6:2] == 5'h1F;
  return b[6:0] == 7'h7F;
endfunction

// Value of an FP8 byte, 0 for NaN and infinity
function automatic real fp8_real(logic [7:0] b, bit e5m2);
  int man_w = FP8_MAN_W[e5m2];
  int bias = FP8_BIAS[e5m2];
  int exponent = e5m2 ? int'(b[6:2]) : int'(b[6:3]);
  int mantissa = e5m2 ? int'(b[1:0]) : int'(b[2:0]);
  real v;
  if (fp8_special(b, e5m2)) return 0.0;
  if (exponent == 0) v = real'(mantissa) * (2.0 ** (1 - bias - man_w));
  else v = (1.0 + real'(mantissa) / real'(1 << man_w)) * (2.0 ** (exponent - bias));
  return b[7] ? -v : v;
endfunction

// Random finite FP8 with unbiased exponent in [lo, hi], or a subnormal with the given odds
function automatic logic [7:0] fp8_rand(bit e5m2, int lo, int hi, int subnormal_pct = 0);
  int bias = FP8_BIAS[e5m2];
  int man_w = FP8_MAN_W[e5m2];
  int top = e5m2 ? 30 : 15;
  int exponent;
  int mantissa = $urandom_range((1 << man_w) - 1, 0);
  bit sign = 1'($urandom);
  if ($urandom_range(99, 0) < subnormal_pct) begin
    return fp8_pack(e5m2, sign, 0, $urandom_range((1 << man_w) - 1, 1));
  end
  exponent = $urandom_range(hi, lo) + bias;
  if (exponent < 1) exponent = 1;
  if (exponent > top) exponent = top;
  // E4M3 keeps S.1111.111 for NaN
  if (!e5m2 && exponent == 15 && mantissa == 7) mantissa = 6;
  return fp8_pack(e5m2, sign, exponent, mantissa);
endfunction

// 0x7F is a NaN in both formats
function automatic logic [7:0] fp8_nan(bit e5m2);
  return e5m2 ? 8'h7F : 8'h7F;
endfunction

function automatic logic [7:0] fp8_inf(bit e5m2, bit sign);
  // E4M3 has no infinity, so its largest special is the NaN
  return e5m2 ? {sign, 7'h7C} : {sign, 7'h7F};
endfunction

function automatic logic [7:0] fp8_max(bit e5m2, bit sign);
  return e5m2 ? {sign, 7'h7B} : {sign, 7'h7E};
endfunction

// Real to FP32 with round to nearest even, normal results only. Verilator has no shortreal,
// so the conversion goes through the double's bits.
function automatic fp32_t fp32_of(real v);
  logic [63:0] bits = $realtobits(v);
  int exponent = int'(bits[62:52]) - 1023;
  logic [23:0] kept = {1'b1, bits[51:29]};
  logic [28:0] rest = bits[28:0];
  if (v == 0.0) return {bits[63], 31'd0};
  if (rest > 29'h1000_0000 || (rest == 29'h1000_0000 && kept[0])) kept++;
  if (kept == 24'd0) exponent++;
  if (exponent > 127) return {bits[63], 8'hFF, 23'd0};
  if (exponent < -126) return {bits[63], 31'd0};
  return {bits[63], 8'(exponent + 127), kept[22:0]};
endfunction

function automatic real fp32_real(fp32_t b);
  logic [63:0] bits;
  if (b[30:23] == 8'd0) return 0.0;
  bits = {b[31], 11'(int'(b[30:23]) - 127 + 1023), b[22:0], 29'd0};
  return $bitstoreal(bits);
endfunction

// FP32 2^e with a random mantissa, for scales
function automatic fp32_t fp32_rand_scale(int lo, int hi);
  int exponent = $urandom_range(hi - lo, 0) + lo;
  return {1'b0, 8'(exponent + 127), 23'($urandom)};
endfunction

function automatic row_data_t rand_row();
  row_data_t d;
  for (int n = 0; n < ROW_BYTES / 4; n++) d[32*n+:32] = $urandom;
  return d;
endfunction

function automatic addr_t rand_addr64();
  return {$urandom, $urandom};
endfunction

// A done report with the codes of the interface, in the port's type
function automatic att_done_t done_report(id_t id, done_status_e status, cause_t cause = '0,
                                          request_stream_e stream = READ_DESC,
                                          flags_t flags = '0, addr_t addr = '0);
  att_done_t r;
  r.id     = id;
  r.status = status_e'(status);
  r.cause  = cause;
  r.stream = stream_e'(stream);
  r.flags  = flags;
  r.addr   = addr;
  return r;
endfunction

function automatic int ceil_log2(longint unsigned v);
  int n = 0;
  while ((64'd1 << n) < v) n++;
  return n;
endfunction

// TESTBENCH SETTINGS
class mxu_att_tb_cfg;
  int lat_min = 4;
  int lat_max = 30;
  int ready_pct = 100;  // odds of i_mem_req_ready high in a cycle
  int ready_burst_max = 4;  // cycles of one ready or stall burst
  int gap_pct = 0;  // odds of a cycle without a command offer
  int reg_gap_pct = 0;
  int stall_limit = 4000;  // cycles without port activity while work is pending
  int idle_hold;  // cycles of i_mem_idle held low after each reset

  function void fixed_latency(int cycles);
    lat_min   = cycles;
    lat_max   = cycles;
    ready_pct = 100;
  endfunction

  function void random_latency(int lo = 4, int hi = 30, int ready = 80);
    lat_min   = lo;
    lat_max   = hi;
    ready_pct = ready;
  endfunction
endclass
