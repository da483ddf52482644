// Unit testbench of the request walker against a model of the address, order and stop rules.
module tb_att_walk;
  import mxu_att_pkg::*;
  import mxu_att_spec_pkg::*;

  // Command numbers and records are passed whole and read in part.
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int MAX_CMDS = 1200;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int STALL_CYCLES = 20_000;  // no report for this long fails the phase
  localparam int ROW_BYTES = 64;
  localparam int BT_LAT_MIN = 3;
  localparam int PERF_TOKENS = 4096;
  localparam real PERF_MIN_RATE = 0.97;  // K and V rows per cycle

  typedef logic [63:0] u64_t;

  typedef struct {
    att_ctx_t ctx;
    int       bank;
    bit       assigned;
    bit       launched;
    bit       reported;
    longint   launch_cycle;
    bit       stopped;
    longint   stop_cycle;
    longint   stop_at;       // cycle at which the bench stops the command, or -1
    int       bt_fault_row;  // block-table row answered with a fault, or -1
    int       q_total;
    int       q_granted;
    bit       q_closed;
    u64_t     bt_first_row;
    int       bt_rows;
    int       bt_seen;
    longint   first_block;
    longint   last_block;
    longint   k_next_block;
    bit       k_done;
    int       k_released;
    int       v_released;
  } cmd_t;

  // A reserved block, in the order of its reservation
  typedef struct {
    int       cmd;
    longint   block;        // -1 for a stub
    bit       v;
    int       start;
    att_blk_t blk;
    int       expected;
    int       seen;
    bit       closed;
    longint   close_cycle;
  } blk_rec_t;

  typedef struct {
    longint      due;
    att_rd_rsp_t rsp;
  } bt_rsp_t;

  // DUT
  logic                            clk;
  logic                            rst_n;
  att_ctx_t     [     N_BANKS-1:0] ctx;
  logic                            launch_valid;
  logic                            launch_bank;
  logic                            launch_ready;
  logic         [     N_BANKS-1:0] older_busy;
  logic         [     N_BANKS-1:0] read_stop;
  logic         [     N_BANKS-1:0] stop_next;  // mem raises the stop a cycle after the fault
  bit                              stop_all_next;
  logic                            stop_all;
  logic                            flush;
  att_rd_req_t                     q_req;
  logic                            q_gnt;
  att_rd_req_t                     bt_req;
  logic                            bt_gnt;
  att_rd_req_t                     kv_req;
  logic                            kv_gnt;
  att_rd_rsp_t                     bt_rsp;
  att_q_close_t                    q_close;
  logic         [     N_BANKS-1:0] q_free;
  att_alloc_t                      alloc;
  att_close_t                      close;
  logic         [N_HALF_SLOTS-1:0] k_free;
  logic         [N_HALF_SLOTS-1:0] v_free;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  mxu_att_walk u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_ctx         (ctx),
      .i_launch_valid(launch_valid),
      .i_launch_bank (launch_bank),
      .o_launch_ready(launch_ready),
      .i_older_busy  (older_busy),
      .i_read_stop   (read_stop),
      .i_stop_all    (stop_all),
      .i_flush       (flush),
      .o_q_req       (q_req),
      .i_q_gnt       (q_gnt),
      .o_bt_req      (bt_req),
      .i_bt_gnt      (bt_gnt),
      .o_kv_req      (kv_req),
      .i_kv_gnt      (kv_gnt),
      .i_bt_rsp      (bt_rsp),
      .o_q_close     (q_close),
      .i_q_free      (q_free),
      .o_alloc       (alloc),
      .o_close       (close),
      .i_k_free      (k_free),
      .i_v_free      (v_free)
  );

  // BENCH STATE
  cmd_t cmds[MAX_CMDS];
  int n_cmds;
  int next_launch;  // oldest command not yet launched
  int bank_cmd[N_BANKS];  // unreported command of each bank, or -1
  int q_cmd;  // command whose Q rows come next
  int k_cmd;  // command whose K blocks come next
  blk_rec_t open_q[$];  // reserved and not closed, K and V in reservation order
  blk_rec_t k_wait_v[$];  // reserved for K, V not yet reserved
  blk_rec_t held_k[$];  // in the K buffer, oldest first
  blk_rec_t held_v[$];
  bit busy_k[HALF_SLOTS];
  bit busy_v[HALF_SLOTS];
  int ring_k;
  int ring_v;
  bt_rsp_t bt_pending[$];
  bit q_free_r[N_BANKS];
  longint cycle;
  longint last_progress;
  bit prev_q_valid;
  bit prev_bt_valid;
  bit prev_kv_valid;
  bit prev_q_gnt;
  bit prev_bt_gnt;
  bit prev_kv_gnt;
  logic [N_BANKS-1:0] older_busy_prev;
  logic [N_BANKS-1:0] stop_prev;

  // knobs of the current phase
  int gnt_pct;
  int release_pct;
  int release_lat;
  int bt_lat_max;
  int launch_gap_max;
  int stop_pct;
  int bt_fault_pct;
  longint launch_after;

  // counters
  int n_kv_rows;
  int n_bt_rows;
  int n_q_rows;
  int n_blocks;
  int n_stubs;
  int n_stopped;
  int n_reported;
  longint perf_first;
  longint perf_last;
  int perf_rows;

  task automatic fail(input string reason);
    $display("RESULT: FAIL tb_att_walk cycle %0d: %s", cycle, reason);
    $fatal(1, "tb_att_walk: %s", reason);
  endtask

  // WATCHDOG
  initial begin
    #(longint'(WATCHDOG_CYCLES) * 10);
    fail("watchdog expired");
  end

  // MODEL OF THE ADDRESS RULE
  function automatic logic [31:0] page_number(input int id, input longint page);
    logic [31:0] h;
    h = 32'(id) * 32'h9E37_79B1 ^ 32'(page) * 32'h85EB_CA6B ^ 32'(page >> 32);
    h = h ^ (h >> 15);
    h = h * 32'h2C1B_3C6D;
    h = h ^ (h >> 12);
    if (id % 5 == 1) begin
      h = 32'(page) + 32'h100;  // consecutive pages of a few commands
    end
    return h;
  endfunction

  function automatic int page_tokens_log2(input int c);
    return 4 + int'(cmds[c].ctx.page_code);
  endfunction

  function automatic u64_t row_address(input int c, input longint token, input bit v,
                                       input bit half);
    longint page;
    u64_t   in_page;
    u64_t   base;
    page    = token >> page_tokens_log2(c);
    in_page = u64_t'(token) & ((u64_t'(1) << page_tokens_log2(c)) - 1);
    base    = v ? cmds[c].ctx.v_base : cmds[c].ctx.k_base;
    return base + (u64_t'(page_number(
        c, page
    )) << cmds[c].ctx.page_shift) + in_page * u64_t'(cmds[c].ctx.token_stride) +
        (half ? u64_t'(ROW_BYTES) : 0);
  endfunction

  // The 32-bit word at a byte address as the bench's memory holds it.
  function automatic logic [31:0] memory_word(input int c, input u64_t addr);
    u64_t rel;
    rel = addr - cmds[c].ctx.bt_addr;
    if (rel < (u64_t'(1) << 34)) begin
      return page_number(c, longint'(rel >> 2));
    end
    return 32'(addr) ^ 32'hDEAD_BEEF;
  endfunction

  function automatic att_blk_t expected_blk(input int c, input longint b);
    att_blk_t blk;
    longint   t;
    blk       = '0;
    blk.bank  = 1'(cmds[c].bank);
    blk.d128  = cmds[c].ctx.d128;
    blk.first = b == cmds[c].first_block;
    blk.last  = b == cmds[c].last_block;
    for (int j = 0; j < TOKENS_PER_BLOCK; j++) begin
      t = b * TOKENS_PER_BLOCK + longint'(j);
      blk.mask[j] = t >= longint'(cmds[c].ctx.start_token) && t < longint'(cmds[c].ctx.end_token);
    end
    return blk;
  endfunction

  function automatic int rows_of(input att_blk_t blk);
    return $countones(blk.mask) * (blk.d128 ? 2 : 1);
  endfunction

  // Request k of a block: its token is the k-th unmasked one, both halves in turn at D = 128.
  function automatic att_rd_req_t expected_kv_req(input blk_rec_t r, input int k);
    att_rd_req_t req;
    int          per_token;
    int          first_j;
    int          j;
    bit          half;
    per_token = r.blk.d128 ? 2 : 1;
    first_j   = 0;
    while (!r.blk.mask[first_j]) first_j++;
    j = first_j + k / per_token;
    half = r.blk.d128 && (k % 2 == 1);
    req = '0;
    req.valid = 1'b1;
    req.addr = row_address(r.cmd, r.block * TOKENS_PER_BLOCK + longint'(j), r.v, half);
    req.bank = r.blk.bank;
    req.dest.v = r.v;
    req.dest.slot = HALF_SLOT_W'(half ? (r.start + 1) % HALF_SLOTS : r.start);
    req.dest.token = TOKEN_W'(j);
    return req;
  endfunction

  // COMMAND GENERATION
  function automatic u64_t random_u64();
    return {$urandom, $urandom};
  endfunction

  function automatic u64_t random_row_addr();
    u64_t a;
    case ($urandom_range(
        3
    ))
      0: a = 64'hFFFF_FFFF_FFFF_0000 | u64_t'($urandom_range(32'hFFFF));
      1: a = u64_t'($urandom);
      default: a = random_u64();
    endcase
    return a & ~(u64_t'(ROW_BYTES) - 1);
  endfunction

  task automatic add_cmd(input att_ctx_t c);
    int i;
    longint first_page;
    longint last_page;
    u64_t first_entry;
    u64_t last_entry;
    if (n_cmds >= MAX_CMDS) fail("too many commands");
    i = n_cmds++;
    cmds[i] = '{default: 0};
    cmds[i].ctx = c;
    cmds[i].ctx.valid = 1'b1;
    cmds[i].ctx.id = 8'(i);
    cmds[i].bank = -1;
    cmds[i].stop_at = -1;
    cmds[i].bt_fault_row = -1;
    cmds[i].q_total = int'(c.g) * (c.d128 ? 2 : 1);
    cmds[i].first_block = longint'(c.start_token) / longint'(TOKENS_PER_BLOCK);
    cmds[i].last_block = (longint'(c.end_token) - 1) / longint'(TOKENS_PER_BLOCK);
    cmds[i].k_next_block = cmds[i].first_block;
    first_page = longint'(c.start_token) >> page_tokens_log2(i);
    last_page = (longint'(c.end_token) - 1) >> page_tokens_log2(i);
    first_entry = c.bt_addr + u64_t'(first_page) * 4;
    last_entry = c.bt_addr + u64_t'(last_page) * 4;
    cmds[i].bt_first_row = first_entry & ~(u64_t'(ROW_BYTES) - 1);
    cmds[i].bt_rows = int'((last_entry - cmds[i].bt_first_row) >> 6) + 1;
    if (stop_pct > 0 && $urandom_range(99) < stop_pct) begin
      cmds[i].stop_at = longint'($urandom_range(400));
    end
    if (bt_fault_pct > 0 && $urandom_range(99) < bt_fault_pct) begin
      cmds[i].bt_fault_row = $urandom_range(cmds[i].bt_rows - 1);
    end
  endtask

  function automatic att_ctx_t random_ctx(input int max_len);
    att_ctx_t c;
    longint   len;
    longint   start;
    int       shift_pick;
    c = '0;
    c.g = G_W'($urandom_range(1, G_MAX));
    c.d128 = 1'($urandom_range(1));
    c.page_code = 3'($urandom_range(0, 4));
    shift_pick = $urandom_range(9);
    c.page_shift = 6'(shift_pick < 7 ? $urandom_range(6, 16) :
                      shift_pick < 9 ? $urandom_range(17, 40) : $urandom_range(41, 63));
    c.fence = $urandom_range(4) == 0;
    c.q_addr = random_row_addr();
    c.o_addr = random_row_addr();
    c.bt_addr = random_row_addr() | u64_t'(4 * $urandom_range(15));
    c.k_base = random_row_addr();
    c.v_base = random_row_addr();
    case ($urandom_range(
        3
    ))
      0: c.token_stride = 32'(ROW_BYTES * $urandom_range(1, 4));
      1: c.token_stride = 32'hFFFF_FFC0;
      default: c.token_stride = $urandom & ~32'(ROW_BYTES - 1);
    endcase
    case ($urandom_range(
        9
    ))
      0, 1, 2: len = longint'($urandom_range(1, 20));
      3: len = 1;
      default: len = longint'($urandom_range(1, max_len));
    endcase
    case ($urandom_range(
        5
    ))
      0: start = 64'hFFFF_FFFF - len - longint'($urandom_range(300));
      1: start = longint'($urandom) & 64'hFFFF_FFFF;
      default: start = longint'($urandom_range(5000));
    endcase
    if (start + len > 64'hFFFF_FFFF) start = 64'hFFFF_FFFF - len;
    c.start_token = 32'(start);
    c.end_token   = 32'(start + len);
    return c;
  endfunction

  // DRIVE AND CHECK, once a cycle on the falling edge
  function automatic bit fenced_now(input int c);
    return cmds[c].ctx.fence && older_busy_prev[cmds[c].bank];
  endfunction

  function automatic bit stopped_before(input int c);
    return cmds[c].stopped && cmds[c].stop_cycle < cycle;
  endfunction

  // A request first shown in this cycle was decided in the last one.
  task automatic check_new_request(input string name, input att_rd_req_t req);
    int c;
    c = bank_cmd[req.bank];
    if (c < 0) fail($sformatf("%s request of bank %0d with no command", name, req.bank));
    if (stop_prev[req.bank]) fail($sformatf("%s request of stopped bank %0d", name, req.bank));
    if (fenced_now(c)) fail($sformatf("%s request of fenced command %0d", name, c));
  endtask

  task automatic check_alloc();
    blk_rec_t r;
    int       c;
    att_blk_t want;
    bit       two;
    if (!alloc.valid) return;
    two = alloc.blk.d128;
    r = '{default: 0};
    r.v = alloc.v;
    r.start = int'(alloc.start);
    r.blk = alloc.blk;
    if (!alloc.v) begin
      while (k_cmd < n_cmds && cmds[k_cmd].k_done) k_cmd++;
      c = k_cmd;
      if (c >= n_cmds || !cmds[c].launched) fail("K reservation with no command");
      want = expected_blk(c, cmds[c].k_next_block);
      r.cmd = c;
      r.block = cmds[c].k_next_block;
      if (alloc.blk == want) begin
        r.expected = rows_of(want);
        cmds[c].k_next_block++;
        cmds[c].k_done = want.last;
      end else if (cmds[c].stopped && cmds[c].stop_cycle < cycle && alloc.blk.mask == '0 &&
                   alloc.blk.last && alloc.blk.first == want.first &&
                   alloc.blk.bank == want.bank && alloc.blk.d128 == want.d128) begin
        r.block = -1;
        r.expected = 0;
        cmds[c].k_done = 1'b1;
        n_stubs++;
      end else begin
        fail($sformatf(
             "K reservation of command %0d block %0d: blk %h, expected %h",
             c,
             cmds[c].k_next_block,
             alloc.blk,
             want
             ));
      end
      if (alloc.start != HALF_SLOT_W'(ring_k)) fail("K reservation out of ring order");
      if (busy_k[ring_k] || (two && busy_k[(ring_k+1)%HALF_SLOTS])) fail("K half-slot busy");
      if (k_wait_v.size() > 1) fail("K reserved two blocks ahead of V");
      busy_k[ring_k] = 1'b1;
      if (two) busy_k[(ring_k+1)%HALF_SLOTS] = 1'b1;
      ring_k = (ring_k + (two ? 2 : 1)) % HALF_SLOTS;
      k_wait_v.push_back(r);
      held_k.push_back(r);
    end else begin
      if (k_wait_v.size() == 0) fail("V reservation ahead of its K");
      r.cmd = k_wait_v[0].cmd;
      r.block = k_wait_v[0].block;
      r.expected = k_wait_v[0].expected;
      c = r.cmd;
      if (alloc.blk != k_wait_v[0].blk) begin
        fail($sformatf("V reservation blk %h, K had %h", alloc.blk, k_wait_v[0].blk));
      end
      // K one block ahead: inside a command always, into the next one when it could go.
      if (k_wait_v.size() == 1) begin
        if (!alloc.blk.last) fail("V reserved before K of the next block");
        if (c + 1 < n_cmds && cmds[c+1].launched && cmds[c+1].launch_cycle <= cycle - 2 &&
            !fenced_now(
                c + 1
            ) && !cmds[c+1].k_done) begin
          fail("V of a last block reserved before K of the held next command");
        end
      end
      if (alloc.start != HALF_SLOT_W'(ring_v)) fail("V reservation out of ring order");
      if (busy_v[ring_v] || (two && busy_v[(ring_v+1)%HALF_SLOTS])) fail("V half-slot busy");
      busy_v[ring_v] = 1'b1;
      if (two) busy_v[(ring_v+1)%HALF_SLOTS] = 1'b1;
      ring_v = (ring_v + (two ? 2 : 1)) % HALF_SLOTS;
      void'(k_wait_v.pop_front());
      held_v.push_back(r);
    end
    open_q.push_back(r);
    n_blocks++;
  endtask

  task automatic check_close();
    blk_rec_t r;
    if (!close.valid) return;
    if (open_q.size() == 0) fail("close with no open block");
    r = open_q.pop_front();
    if (close.v != r.v || int'(close.start) != r.start) fail("close of a block out of order");
    if (int'(close.count) != r.seen) begin
      fail($sformatf("close count %0d, %0d rows requested", close.count, r.seen));
    end
    if (!cmds[r.cmd].stopped && r.seen != r.expected) begin
      fail($sformatf("block closed with %0d of %0d rows", r.seen, r.expected));
    end
    if (r.v) begin
      foreach (held_v[i]) begin
        if (held_v[i].start == r.start && !held_v[i].closed) begin
          held_v[i].closed = 1'b1;
          held_v[i].close_cycle = cycle;
          break;
        end
      end
    end else begin
      foreach (held_k[i]) begin
        if (held_k[i].start == r.start && !held_k[i].closed) begin
          held_k[i].closed = 1'b1;
          held_k[i].close_cycle = cycle;
          break;
        end
      end
    end
  endtask

  task automatic check_q_close();
    int c;
    if (!q_close.valid) return;
    while (q_cmd < n_cmds && cmds[q_cmd].q_closed) q_cmd++;
    c = q_cmd;
    if (c >= n_cmds || !cmds[c].launched) fail("Q close with no command");
    if (int'(q_close.bank) != cmds[c].bank) fail("Q close of the wrong bank");
    if (int'(q_close.count) != cmds[c].q_granted) fail("Q close count differs from rows sent");
    if (!cmds[c].stopped && cmds[c].q_granted != cmds[c].q_total) fail("Q rows missing");
    if (cmds[c].q_granted == 0 && !q_free_r[cmds[c].bank]) fail("Q close while the Q bank is busy");
    cmds[c].q_closed = 1'b1;
    q_free_r[cmds[c].bank] = 1'b0;
  endtask

  task automatic handle_q();
    int c;
    att_rd_req_t want;
    q_gnt = 1'b0;
    if (!q_req.valid) return;
    if (!prev_q_valid || prev_q_gnt) begin
      check_new_request("Q", q_req);
      while (q_cmd < n_cmds && cmds[q_cmd].q_closed) q_cmd++;
      if (q_cmd >= n_cmds) fail("Q request with no command");
      if (cmds[q_cmd].q_granted == 0 && !q_free_r[q_req.bank])
        fail("Q row before the Q bank is free");
    end
    if (stop_all || $urandom_range(99) >= gnt_pct) return;
    q_gnt = 1'b1;
    c = q_cmd;
    want = '0;
    want.valid = 1'b1;
    want.addr = cmds[c].ctx.q_addr + u64_t'(ROW_BYTES * cmds[c].q_granted);
    want.bank = 1'(cmds[c].bank);
    want.dest.token = TOKEN_W'(cmds[c].ctx.d128 ? cmds[c].q_granted : 2 * cmds[c].q_granted);
    if (q_req !== want) fail($sformatf("Q request %h, expected %h", q_req, want));
    if (cmds[c].q_granted >= cmds[c].q_total) fail("too many Q rows");
    cmds[c].q_granted++;
    q_free_r[cmds[c].bank] = 1'b0;
    n_q_rows++;
  endtask

  task automatic handle_bt();
    int c;
    bt_rsp_t p;
    u64_t row;
    bt_gnt = 1'b0;
    if (!bt_req.valid) return;
    if (!prev_bt_valid || prev_bt_gnt) check_new_request("block-table", bt_req);
    if (stop_all || $urandom_range(99) >= gnt_pct) return;
    bt_gnt = 1'b1;
    c = bank_cmd[bt_req.bank];
    row = cmds[c].bt_first_row + u64_t'(ROW_BYTES * cmds[c].bt_seen);
    if (cmds[c].bt_seen >= cmds[c].bt_rows) fail("block-table row past the last page");
    if (bt_req.addr !== row) fail($sformatf("block-table row %h, expected %h", bt_req.addr, row));
    if (int'(bt_req.dest.slot) > 1 || bt_req.dest.v || bt_req.dest.token != '0)
      fail("block-table dest");
    p.due = cycle + longint'($urandom_range(BT_LAT_MIN, bt_lat_max));
    p.rsp = '0;
    p.rsp.valid = 1'b1;
    p.rsp.bank = bt_req.bank;
    p.rsp.dest = bt_req.dest;
    for (int k = 0; k < 16; k++) begin
      p.rsp.data[32*k+:32] = memory_word(c, row + u64_t'(4 * k));
    end
    p.rsp.fault = cmds[c].bt_fault_row == cmds[c].bt_seen;
    bt_pending.push_back(p);
    cmds[c].bt_seen++;
    n_bt_rows++;
  endtask

  task automatic handle_kv();
    att_rd_req_t want;
    kv_gnt = 1'b0;
    if (!kv_req.valid) return;
    if (!prev_kv_valid || prev_kv_gnt) check_new_request("K/V", kv_req);
    if (stop_all || $urandom_range(99) >= gnt_pct) return;
    kv_gnt = 1'b1;
    if (open_q.size() == 0) fail("K/V request with no open block");
    if (open_q[0].seen >= open_q[0].expected) fail("K/V request past the block's rows");
    want = expected_kv_req(open_q[0], open_q[0].seen);
    if (kv_req !== want) fail($sformatf("K/V request %h, expected %h", kv_req, want));
    open_q[0].seen++;
    n_kv_rows++;
    if (perf_first < 0) perf_first = cycle;
    perf_last = cycle;
    perf_rows++;
  endtask

  task automatic deliver_bt();
    int pick;
    bt_rsp = '0;
    pick   = -1;
    foreach (bt_pending[i]) begin
      if (bt_pending[i].due <= cycle && (pick < 0 || $urandom_range(1) == 0)) pick = i;
    end
    if (pick < 0) return;
    bt_rsp = bt_pending[pick].rsp;
    bt_pending.delete(pick);
    if (bt_rsp.fault) begin
      stop_next[bt_rsp.bank] = 1'b1;
      mark_stopped(bank_cmd[bt_rsp.bank]);
    end
  endtask

  task automatic mark_stopped(input int c);
    if (c < 0 || cmds[c].stopped) return;
    cmds[c].stopped = 1'b1;
    cmds[c].stop_cycle = cycle;
    n_stopped++;
  endtask

  // A command reports only when mem holds nothing more of its bank.
  function automatic bit bt_outstanding(input int bank);
    foreach (bt_pending[i]) begin
      if (int'(bt_pending[i].rsp.bank) == bank) return 1'b1;
    end
    return 1'b0;
  endfunction

  // CONSUMERS
  // K leaves in order once its command's Q is closed, V in order once its K has left.
  task automatic release_blocks();
    blk_rec_t r;
    int c;
    if (held_k.size() > 0) begin
      r = held_k[0];
      c = r.cmd;
      if (r.closed && cycle >= r.close_cycle + longint'(release_lat) && cmds[c].q_closed && $urandom_range(
              99
          ) < release_pct) begin
        void'(held_k.pop_front());
        busy_k[r.start] = 1'b0;
        if (r.blk.d128) busy_k[(r.start+1)%HALF_SLOTS] = 1'b0;
        cmds[c].k_released++;
        if (r.blk.last) q_free_r[cmds[c].bank] = 1'b1;
      end
    end
    if (held_v.size() > 0) begin
      r = held_v[0];
      c = r.cmd;
      if (r.closed && cycle >= r.close_cycle + longint'(release_lat) &&
          cmds[c].k_released > cmds[c].v_released && $urandom_range(
              99
          ) < release_pct && !(r.blk.last && bt_outstanding(
              cmds[c].bank
          ))) begin
        void'(held_v.pop_front());
        busy_v[r.start] = 1'b0;
        if (r.blk.d128) busy_v[(r.start+1)%HALF_SLOTS] = 1'b0;
        cmds[c].v_released++;
        if (r.blk.last) report(c);
      end
    end
  endtask

  task automatic report(input int c);
    if (!cmds[c].q_closed) fail("command done before its Q close");
    if (!cmds[c].stopped) begin
      if (cmds[c].bt_seen != cmds[c].bt_rows) fail("block-table rows missing");
      if (cmds[c].k_next_block != cmds[c].last_block + 1) fail("blocks missing");
    end
    cmds[c].reported = 1'b1;
    bank_cmd[cmds[c].bank] = -1;
    n_reported++;
    last_progress = cycle;
  endtask

  // COMMAND FLOW
  task automatic drive_launch();
    int c;
    int free_bank;
    c = next_launch;
    if (c >= n_cmds || cycle < launch_after || stop_all) begin
      launch_valid = 1'b0;
      return;
    end
    if (!cmds[c].assigned) begin
      free_bank = -1;
      for (int b = 0; b < N_BANKS; b++) begin
        if (bank_cmd[b] < 0 && (free_bank < 0 || $urandom_range(1) == 0)) free_bank = b;
      end
      if (free_bank < 0) begin
        launch_valid = 1'b0;
        return;
      end
      cmds[c].assigned = 1'b1;
      cmds[c].bank = free_bank;
      bank_cmd[free_bank] = c;
      read_stop[free_bank] = 1'b0;
      stop_next[free_bank] = 1'b0;
      ctx[free_bank] = cmds[c].ctx;
    end
    launch_valid = 1'b1;
    launch_bank  = 1'(cmds[c].bank);
  endtask

  task automatic drive_older_busy();
    for (int b = 0; b < N_BANKS; b++) begin
      older_busy[b] = bank_cmd[b] >= 0 && bank_cmd[1-b] >= 0 && bank_cmd[1-b] < bank_cmd[b];
    end
  endtask

  task automatic drive_stops();
    int c;
    for (int b = 0; b < N_BANKS; b++) begin
      if (stop_next[b]) read_stop[b] = 1'b1;
      stop_next[b] = 1'b0;
      c = bank_cmd[b];
      if (c >= 0 && cmds[c].launched && cmds[c].stop_at >= 0 &&
          cycle >= cmds[c].launch_cycle + cmds[c].stop_at) begin
        read_stop[b] = 1'b1;
        mark_stopped(c);
      end
    end
  endtask

  task automatic tick();
    @(negedge clk);
    cycle++;
    if (!rst_n || flush) return;

    // The buffer model shows a reservation or a release from the next cycle on.
    for (int h = 0; h < HALF_SLOTS; h++) begin
      k_free[h] = !busy_k[h];
      v_free[h] = !busy_v[h];
    end

    // outputs of this cycle
    // A stop shows in this cycle before the grants are decided, as the registered stop of mem
    // does, and the walker withdraws a request of the stopped bank at once.
    older_busy_prev = older_busy;
    stop_prev = read_stop | {N_BANKS{stop_all}};
    drive_stops();
    if (stop_all_next) stop_all = 1'b1;
    stop_all_next = 1'b0;
    #1;
    check_alloc();
    check_close();
    check_q_close();
    handle_q();
    handle_bt();
    handle_kv();
    prev_q_valid = q_req.valid;
    prev_bt_valid = bt_req.valid;
    prev_kv_valid = kv_req.valid;
    prev_q_gnt = q_gnt;
    prev_bt_gnt = bt_gnt;
    prev_kv_gnt = kv_gnt;

    // inputs of this cycle
    for (int b = 0; b < N_BANKS; b++) q_free[b] = q_free_r[b];
    deliver_bt();
    release_blocks();
    drive_older_busy();
    drive_launch();

    // launch handshake
    #2;
    if (launch_valid && launch_ready) begin
      cmds[next_launch].launched = 1'b1;
      cmds[next_launch].launch_cycle = cycle;
      next_launch++;
      launch_after = cycle + longint'($urandom_range(launch_gap_max));
    end
    if (cycle - last_progress > longint'(STALL_CYCLES)) fail("no progress");
  endtask

  task automatic reset_model();
    for (int b = 0; b < N_BANKS; b++) begin
      bank_cmd[b] = -1;
      q_free_r[b] = 1'b1;
    end
    for (int h = 0; h < HALF_SLOTS; h++) begin
      busy_k[h] = 1'b0;
      busy_v[h] = 1'b0;
    end
    open_q.delete();
    k_wait_v.delete();
    held_k.delete();
    held_v.delete();
    bt_pending.delete();
    ring_k = 0;
    ring_v = 0;
    q_cmd = n_cmds;
    k_cmd = n_cmds;
    next_launch = n_cmds;
    prev_q_valid = 1'b0;
    prev_bt_valid = 1'b0;
    prev_kv_valid = 1'b0;
    read_stop = '0;
    stop_next = '0;
    older_busy = '0;
    launch_valid = 1'b0;
    q_gnt = 1'b0;
    bt_gnt = 1'b0;
    kv_gnt = 1'b0;
    bt_rsp = '0;
    k_free = '1;
    v_free = '1;
    q_free = '1;
  endtask

  // Queue the commands of a phase behind those already run.
  task automatic begin_phase(input string name);
    $display("tb_att_walk: phase %s from cycle %0d", name, cycle);
    q_cmd = n_cmds;
    k_cmd = n_cmds;
    next_launch = n_cmds;
    last_progress = cycle;
  endtask

  task automatic run_phase();
    while (n_reported < n_cmds) tick();
    for (int i = 0; i < 20; i++) tick();
    if (open_q.size() != 0 || k_wait_v.size() != 0 || held_k.size() != 0 ||
        held_v.size() != 0) begin
      fail("blocks left at the end of a phase");
    end
    if (q_req.valid || bt_req.valid || kv_req.valid) fail("request left at the end of a phase");
  endtask

  task automatic set_knobs(input int gnt, input int rel, input int lat, input int bt_lat,
                           input int gap, input int stop, input int fault);
    gnt_pct = gnt;
    release_pct = rel;
    release_lat = lat;
    bt_lat_max = bt_lat;
    launch_gap_max = gap;
    stop_pct = stop;
    bt_fault_pct = fault;
  endtask

  // PHASES
  task automatic directed_phase();
    att_ctx_t c;
    begin_phase("directed");
    set_knobs(100, 100, 1, 6, 0, 0, 0);
    for (int code = 0; code <= 4; code++) begin
      for (int d = 0; d < 2; d++) begin
        c = random_ctx(1);
        c.fence = 1'b0;
        c.d128 = 1'(d);
        c.g = G_W'(code + 1 + 3 * d);
        c.page_code = 3'(code);
        c.page_shift = code == 4 ? 6'd63 : 6'(6 + code);
        c.start_token = 32'(17 + 100 * code);
        c.end_token = c.start_token + 32'((16 << code) + 20);
        add_cmd(c);
      end
    end
    c = random_ctx(1);
    c.start_token = 32'hFFFF_FFF0;
    c.end_token = 32'hFFFF_FFFF;
    c.page_code = 3'd4;
    add_cmd(c);
    c = random_ctx(1);
    c.start_token = 32'd15;
    c.end_token = 32'd16;
    add_cmd(c);
    c.start_token = 32'd16;
    c.end_token   = 32'd17;
    add_cmd(c);
    run_phase();
  endtask

  task automatic random_phase(input string name, input int count, input int max_len);
    begin_phase(name);
    for (int i = 0; i < count; i++) add_cmd(random_ctx(max_len));
    run_phase();
  endtask

  // Abort in the middle of traffic: stop_all, nothing granted, responses drain, then flush.
  task automatic abort_phase();
    int wait_cycles;
    begin_phase("abort");
    set_knobs(80, 60, 2, 12, 4, 0, 0);
    for (int i = 0; i < 6; i++) add_cmd(random_ctx(400));
    wait_cycles = $urandom_range(20, 300);
    for (int i = 0; i < wait_cycles; i++) tick();
    stop_all_next = 1'b1;
    tick();
    for (int b = 0; b < N_BANKS; b++) begin
      if (bank_cmd[b] >= 0 && cmds[bank_cmd[b]].launched) mark_stopped(bank_cmd[b]);
    end
    for (int i = 0; i < 40 || bt_pending.size() > 0; i++) tick();
    @(negedge clk);
    cycle++;
    flush = 1'b1;
    @(negedge clk);
    cycle++;
    flush = 1'b0;
    for (int i = n_cmds - 6; i < n_cmds; i++) cmds[i].reported = 1'b1;
    n_reported = n_cmds;
    reset_model();
    for (int i = 0; i < 3; i++) begin
      @(negedge clk);
      cycle++;
      if (q_req.valid || bt_req.valid || kv_req.valid || alloc.valid || close.valid ||
          q_close.valid || !launch_ready) begin
        fail("walker not cleared by the flush");
      end
    end
    stop_all = 1'b0;
  endtask

  // One long command with a port that takes a row every cycle.
  task automatic perf_phase(input bit d128, input int code);
    att_ctx_t c;
    real rate;
    begin_phase($sformatf("rate D%0d page %0d", d128 ? 128 : 64, 16 << code));
    set_knobs(100, 100, 2, 8, 0, 0, 0);
    c = random_ctx(1);
    c.fence = 1'b0;
    c.d128 = d128;
    c.page_code = 3'(code);
    c.start_token = 32'd5;
    c.end_token = 32'(5 + PERF_TOKENS);
    add_cmd(c);
    perf_first = -1;
    perf_rows  = 0;
    run_phase();
    rate = real'(perf_rows) / real'(perf_last - perf_first + 1);
    $display("tb_att_walk: %0d K and V rows in %0d cycles, %0.3f a cycle", perf_rows,
             perf_last - perf_first + 1, rate);
    if (rate < PERF_MIN_RATE) fail($sformatf("row rate %0.3f below %0.2f", rate, PERF_MIN_RATE));
  endtask

  initial begin
    n_cmds = 0;
    cycle = 0;
    n_reported = 0;
    perf_first = -1;
    rst_n = 1'b0;
    flush = 1'b0;
    stop_all = 1'b0;
    launch_after = 0;
    ctx = '0;
    launch_bank = 1'b0;
    reset_model();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    directed_phase();
    set_knobs(100, 100, 1, 8, 2, 0, 0);
    random_phase("random, open port", 120, 300);
    set_knobs(60, 40, 4, 20, 30, 0, 0);
    random_phase("random, backpressure", 150, 300);
    set_knobs(85, 70, 2, 12, 10, 35, 0);
    random_phase("read stops", 150, 300);
    set_knobs(85, 70, 2, 12, 10, 0, 30);
    random_phase("block-table faults", 100, 1500);
    abort_phase();
    set_knobs(90, 80, 2, 10, 5, 10, 5);
    random_phase("after abort", 60, 300);
    perf_phase(1'b1, 0);
    perf_phase(1'b0, 0);
    perf_phase(1'b1, 4);

    $display("tb_att_walk: %0d commands, %0d blocks, %0d stubs, %0d stopped", n_cmds, n_blocks,
             n_stubs, n_stopped);
    $display("tb_att_walk: %0d K/V rows, %0d block-table rows, %0d Q rows", n_kv_rows, n_bt_rows,
             n_q_rows);
    if (n_stubs == 0 || n_stopped == 0) fail("no stop was exercised");
    $display("RESULT: PASS");
    $finish;
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
