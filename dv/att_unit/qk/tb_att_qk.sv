// Score path testbench: Q banks, K blocks and score beats against generated vectors.
module tb_att_qk;
  import mxu_att_pkg::*;
  import mxu_att_spec_pkg::*;
  import mxu_att_qk_pkg::*;

  localparam string BLOCK_FILE = "dv/att_tests/cases/qk_blocks.hex";
  localparam string LANE_FILE = "dv/att_tests/cases/qk_lane.hex";
  localparam int MAX_WORDS = 1 << 16;
  localparam int MAX_CMDS = 32;
  localparam int MAX_BLOCKS = 64;
  localparam int MAX_LANE = 2048;
  localparam int PASS_CYCLES = 30_000;
  localparam int MAX_REPORTS = 12;
  localparam int BEATS = 32;
  localparam int FIRST_BEAT_DELAY = 11;  // first K read to first beat is L + 11
  localparam int IDLE_WINDOW = 20;
  localparam logic [31:0] BLOCK_MAGIC = 32'h514B_0001;
  localparam logic [31:0] LANE_MAGIC = 32'h514C_0001;

  typedef enum int {
    PASS_TIMING,
    PASS_GATED,
    PASS_STRESS,
    PASS_FLUSH
  } pass_e;

  // VECTORS
  logic [31:0] words[MAX_WORDS];
  int n_cmds;
  int n_blocks;
  int cmd_g[MAX_CMDS];
  bit cmd_d128[MAX_CMDS];
  bit cmd_q_e5m2[MAX_CMDS];
  bit cmd_k_e5m2[MAX_CMDS];
  logic [31:0] cmd_scale[MAX_CMDS];
  logic [7:0] cmd_q[MAX_CMDS][G_MAX][D_MAX];
  int cmd_last_block[MAX_CMDS];
  int blk_cmd[MAX_BLOCKS];
  logic [15:0] blk_mask[MAX_BLOCKS];
  bit blk_first[MAX_BLOCKS];
  bit blk_last[MAX_BLOCKS];
  logic [7:0] blk_k[MAX_BLOCKS][BLOCK_TOKENS][D_MAX];
  logic [7:0] blk_q_nan[MAX_BLOCKS];
  bit blk_k_nan[MAX_BLOCKS];
  logic [31:0] blk_t[MAX_BLOCKS][G_MAX*BLOCK_TOKENS];

  // DUT
  logic clk;
  logic rst_n;
  logic scan_en;
  logic gate_en;
  logic flush;
  att_ctx_t [N_BANKS-1:0] ctx;
  att_rd_rsp_t q_rsp;
  att_q_close_t q_close;
  logic [N_BANKS-1:0] q_free;
  att_head_t k_head;
  logic k_release;
  att_slice_rd_t k_rd;
  att_slice_t k_rd_data;
  att_score_t score;
  logic score_ready;

  mxu_att_qk u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_scan_en    (scan_en),
      .i_gate_en    (gate_en),
      .i_flush      (flush),
      .i_ctx        (ctx),
      .i_q_rsp      (q_rsp),
      .i_q_close    (q_close),
      .o_q_free     (q_free),
      .i_k_head     (k_head),
      .o_k_release  (k_release),
      .o_k_rd       (k_rd),
      .i_k_rd_data  (k_rd_data),
      .o_score      (score),
      .i_score_ready(score_ready)
  );

  // LANE UNDER DIRECT TEST
  logic   lane_advance;
  logic   lane_in_valid;
  acc_t   lane_sum;
  acc_t   lane_carry;
  scale_t lane_scale;
  logic   lane_out_valid;
  fp32_t  lane_t;

  mxu_att_qk_round u_lane (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_flush  (1'b0),
      .i_advance(lane_advance),
      .i_valid  (lane_in_valid),
      .i_sum    (lane_sum),
      .i_carry  (lane_carry),
      .i_scale  (lane_scale),
      .o_valid  (lane_out_valid),
      .o_t      (lane_t)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Edges of one cell's accumulator clock, for the gating check
  int gated_edges;
  always @(posedge u_dut.g_row[0].g_token[0].u_cell.acc_clk) gated_edges++;

  int errors;
  int checked;
  int cycle;

  task automatic fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // FILE READING
  task automatic load_blocks();
    int at;
    $readmemh(BLOCK_FILE, words);
    if (words[0] !== BLOCK_MAGIC) $fatal(1, "RESULT: FAIL bad or missing %s", BLOCK_FILE);
    n_cmds = int'(words[1]);
    n_blocks = int'(words[2]);
    at = 3;
    for (int c = 0; c < n_cmds; c++) begin
      cmd_g[c] = int'(words[at][3:0]);
      cmd_d128[c] = words[at][4];
      cmd_q_e5m2[c] = words[at][5];
      cmd_k_e5m2[c] = words[at][6];
      cmd_scale[c] = words[at+1];
      at += 2;
      for (int g = 0; g < G_MAX; g++) begin
        for (int w = 0; w < (cmd_d128[c] ? 32 : 16); w++) begin
          for (int b = 0; b < 4; b++) cmd_q[c][g][4*w+b] = words[at][8*b+:8];
          at++;
        end
      end
    end
    for (int n = 0; n < n_blocks; n++) begin
      int c;
      c = int'(words[at][7:0]);
      blk_cmd[n] = c;
      blk_mask[n] = words[at][23:8];
      blk_first[n] = words[at][24];
      blk_last[n] = words[at][25];
      if (blk_last[n]) cmd_last_block[c] = n;
      at++;
      for (int j = 0; j < BLOCK_TOKENS; j++) begin
        for (int w = 0; w < (cmd_d128[c] ? 32 : 16); w++) begin
          for (int b = 0; b < 4; b++) blk_k[n][j][4*w+b] = words[at][8*b+:8];
          at++;
        end
      end
      blk_q_nan[n] = words[at][7:0];
      blk_k_nan[n] = words[at][8];
      at++;
      for (int i = 0; i < cmd_g[c] * BLOCK_TOKENS; i++) begin
        blk_t[n][i] = words[at];
        at++;
      end
    end
    $display("tb_att_qk: %0d commands, %0d blocks", n_cmds, n_blocks);
  endtask

  // MODEL STATE
  // K buffer: six half-slots of 16 tokens x 64 bytes, allocated in ring order
  logic [7:0] slot_k[HALF_SLOTS][BLOCK_TOKENS][64];
  bit slot_busy[HALF_SLOTS];
  int ring_head;
  int alloc_next;  // next block to allocate
  int alloc_start[MAX_BLOCKS];
  int alloc_ready[MAX_BLOCKS];  // cycle from which the block is complete
  int head_block;  // oldest allocated block not yet released
  int reads_seen[MAX_BLOCKS];

  // Q sender
  int q_cmd;  // next command to send
  int q_rows_left;
  int q_row_order[$];
  int q_row_at;
  bit q_close_done;
  int q_close_at;  // rows sent before the close
  int q_last_drive;  // last cycle with a row or close driven
  int bank_cmd[N_BANKS];

  // Checker
  int beat_block;
  int beat_index;
  int beats_done[MAX_CMDS];
  int first_read[MAX_BLOCKS];
  int first_beat[MAX_BLOCKS];
  int timing_read[MAX_BLOCKS];
  int timing_beat[MAX_BLOCKS];
  int prev_start;
  int prev_length;

  pass_e pass;
  bit stressed;
  int back_to_back;
  int drain_holds;

  function automatic int block_length(int n);
    return cmd_d128[blk_cmd[n]] ? 64 : 32;
  endfunction

  function automatic int block_slots(int n);
    return cmd_d128[blk_cmd[n]] ? 2 : 1;
  endfunction

  task automatic model_reset();
    for (int s = 0; s < HALF_SLOTS; s++) slot_busy[s] = 0;
    ring_head = 0;
    alloc_next = 0;
    head_block = 0;
    q_cmd = 0;
    q_rows_left = 0;
    q_close_done = 1;
    q_last_drive = 0;
    beat_block = 0;
    beat_index = 0;
    prev_start = -1;
    prev_length = 0;
    for (int b = 0; b < N_BANKS; b++) bank_cmd[b] = -1;
    for (int c = 0; c < MAX_CMDS; c++) beats_done[c] = 0;
    for (int n = 0; n < MAX_BLOCKS; n++) begin
      reads_seen[n]  = 0;
      first_read[n]  = -1;
      first_beat[n]  = -1;
      alloc_ready[n] = 0;
    end
    q_rsp   <= '0;
    q_close <= '0;
    k_head  <= '0;
    flush   <= 1'b0;
  endtask

  // A command's bank is free in the engine once the command two back has drained.
  function automatic bit bank_open(int c);
    int older;
    older = c - N_BANKS;
    if (older < 0) return 1;
    return beats_done[older] == BEATS * (cmd_last_block[older] + 1 - first_block_of(older));
  endfunction

  function automatic int first_block_of(int c);
    for (int n = 0; n < n_blocks; n++) if (blk_cmd[n] == c) return n;
    return 0;
  endfunction

  task automatic start_q_command();
    int c;
    int rows;
    int bank;
    c = q_cmd;
    bank = c % N_BANKS;
    ctx[bank] <= '0;
    ctx[bank].valid <= 1'b1;
    ctx[bank].g <= G_W'(cmd_g[c]);
    ctx[bank].d128 <= cmd_d128[c];
    ctx[bank].q_e5m2 <= cmd_q_e5m2[c];
    ctx[bank].k_e5m2 <= cmd_k_e5m2[c];
    ctx[bank].score_scale <= cmd_scale[c];
    bank_cmd[bank] = c;
    rows = cmd_g[c] * (cmd_d128[c] ? 2 : 1);
    q_row_order.delete();
    for (int r = 0; r < rows; r++) q_row_order.push_back(r);
    if (stressed) q_row_order.shuffle();
    q_rows_left = rows;
    q_row_at = 0;
    q_close_done = 0;
    q_close_at = stressed ? $urandom_range(0, rows) : rows;
  endtask

  // One cycle of the Q sender, after the command's context is in place
  task automatic drive_q(bit ctx_settled);
    int c;
    int bank;
    int r;
    att_rd_rsp_t rsp;
    att_q_close_t close;
    rsp = '0;
    close = '0;
    c = q_cmd;
    bank = c % N_BANKS;
    if (ctx_settled && q_cmd < n_cmds && !(stressed && $urandom_range(0, 3) == 0)) begin
      if (!q_close_done && q_row_at == q_close_at) begin
        close.valid  = 1'b1;
        close.bank   = bank[0];
        close.count  = COUNT_W'(cmd_g[c] * (cmd_d128[c] ? 2 : 1));
        q_close_done = 1;
        q_last_drive = cycle;
      end else if (q_rows_left > 0) begin
        int row;
        int half;
        r = q_row_order[q_row_at];
        row = cmd_d128[c] ? r / 2 : r;
        half = cmd_d128[c] ? r % 2 : 0;
        rsp.valid = 1'b1;
        rsp.bank = bank[0];
        rsp.dest.token = TOKEN_W'(row * 2 + half);
        rsp.fault = stressed && $urandom_range(0, 7) == 0;
        for (int b = 0; b < 64; b++) rsp.data[8*b+:8] = cmd_q[c][row][64*half+b];
        q_rows_left--;
        q_row_at++;
        q_last_drive = cycle;
      end
      if (q_close_done && q_rows_left == 0) q_cmd++;
    end
    q_rsp   <= rsp;
    q_close <= close;
  endtask

  task automatic allocate_blocks();
    while (alloc_next < n_blocks) begin
      int n;
      int second;
      n = alloc_next;
      second = (ring_head + 1) % HALF_SLOTS;
      if (slot_busy[ring_head] || (block_slots(n) == 2 && slot_busy[second])) break;
      if (stressed && $urandom_range(0, 2) == 0) break;
      alloc_start[n] = ring_head;
      for (int h = 0; h < block_slots(n); h++) begin
        int s;
        s = (ring_head + h) % HALF_SLOTS;
        slot_busy[s] = 1;
        for (int j = 0; j < BLOCK_TOKENS; j++) begin
          for (int b = 0; b < 64; b++) slot_k[s][j][b] = blk_k[n][j][64*h+b];
        end
      end
      alloc_ready[n] = cycle + (stressed ? $urandom_range(1, 40) : 1);
      ring_head = (ring_head + block_slots(n)) % HALF_SLOTS;
      alloc_next++;
    end
  endtask

  task automatic drive_head();
    att_head_t head;
    head = '0;
    if (head_block < alloc_next && cycle >= alloc_ready[head_block]) begin
      int n;
      n = head_block;
      head.valid = 1'b1;
      head.start = HALF_SLOT_W'(alloc_start[n]);
      head.blk.bank = blk_cmd[n] % N_BANKS != 0;
      head.blk.d128 = cmd_d128[blk_cmd[n]];
      head.blk.mask = blk_mask[n];
      head.blk.first = blk_first[n];
      head.blk.last = blk_last[n];
    end
    k_head <= head;
  endtask

  // K READS AND RELEASE, seen at the end of the cycle that made them
  task automatic serve_k();
    att_slice_t data;
    data = 'x;
    if (k_rd.valid) begin
      int n;
      int index;
      n = head_block;
      if (!k_head.valid) fail("K read without a head");
      index = reads_seen[n];
      if (int'(k_rd.slot) != (alloc_start[n] + index / 16) % HALF_SLOTS ||
          int'(k_rd.slice) != index % 16)
        fail($sformatf("block %0d read %0d: slot %0d slice %0d", n, index, k_rd.slot, k_rd.slice));
      if (index == 0) begin
        first_read[n] = cycle;
        if (pass inside {PASS_TIMING, PASS_GATED} && prev_start >= 0 &&
            cycle - prev_start < prev_length)
          fail($sformatf("block %0d starts %0d cycles after the last", n, cycle - prev_start));
        if (prev_start >= 0 && cycle - prev_start == prev_length) back_to_back++;
        prev_start  = cycle;
        prev_length = block_length(n);
      end
      reads_seen[n]++;
      for (int j = 0; j < BLOCK_TOKENS; j++) begin
        for (int b = 0; b < SLICE_BYTES; b++)
        data[j][8*b+:8] = slot_k[k_rd.slot][j][4*k_rd.slice+b];
      end
    end
    k_rd_data <= data;
    if (k_release) begin
      int n;
      n = head_block;
      if (reads_seen[n] != block_length(n) / 2)
        fail($sformatf("block %0d released after %0d reads", n, reads_seen[n]));
      for (int h = 0; h < block_slots(n); h++) slot_busy[(alloc_start[n]+h)%HALF_SLOTS] = 0;
      head_block++;
    end
  endtask

  // A block that could start must start, when nothing holds the drain.
  task automatic check_no_bubble();
    int n;
    int c;
    n = head_block;
    if (!(pass inside {PASS_TIMING, PASS_GATED}) || !k_head.valid || reads_seen[n] != 0) return;
    c = blk_cmd[n];
    if (prev_start >= 0 && cycle < prev_start + prev_length) return;
    if (bank_cmd[c%N_BANKS] != c || q_cmd <= c || q_last_drive >= cycle - 1) return;
    if (!k_rd.valid) fail($sformatf("block %0d ready but not started", n));
  endtask

  // SCORE CHECKER
  task automatic check_score();
    int n;
    int c;
    int row;
    if (!score.valid) return;
    n = beat_block;
    if (n >= n_blocks) begin
      fail("beat after the last block");
      return;
    end
    c   = blk_cmd[n];
    row = beat_index / 4;
    if (beat_index == 0) begin
      first_beat[n] = cycle;
      if (!score_ready) fail("first beat without ready");
      if (pass inside {PASS_TIMING, PASS_GATED} && cycle - first_read[n] != block_length(
              n
          ) + FIRST_BEAT_DELAY)
        fail($sformatf(
             "block %0d first beat %0d cycles after its first read", n, cycle - first_read[n]));
    end
    if (int'(score.row) != row || int'(score.group) != beat_index % 4)
      fail($sformatf("block %0d beat %0d: row %0d group %0d", n, beat_index, score.row, score.group
           ));
    if (score.blk.bank != (c % N_BANKS != 0) || score.blk.mask != blk_mask[n] ||
        score.blk.first != blk_first[n] || score.blk.last != blk_last[n] ||
        score.blk.d128 != cmd_d128[c])
      fail($sformatf("block %0d beat %0d: block fields", n, beat_index));
    if (score.q_nan !== blk_q_nan[n][row])
      fail($sformatf("block %0d row %0d: q_nan %b", n, row, score.q_nan));
    if (score.k_nan !== blk_k_nan[n]) fail($sformatf("block %0d: k_nan %b", n, score.k_nan));
    if (row < cmd_g[c]) begin
      for (int lane = 0; lane < SCORES_PER_BEAT; lane++) begin
        int j;
        j = 4 * (beat_index % 4) + lane;
        checked++;
        if (score.t[lane] !== blk_t[n][BLOCK_TOKENS*row+j])
          fail($sformatf(
               "block %0d score (%0d, %0d): got %h, expected %h",
               n,
               row,
               j,
               score.t[lane],
               blk_t[n][BLOCK_TOKENS*row+j]
               ));
      end
    end
    beats_done[c]++;
    beat_index++;
    if (beat_index == BEATS) begin
      beat_index = 0;
      beat_block++;
    end
  endtask

  // PASS
  task automatic reset_dut();
    rst_n <= 1'b0;
    model_reset();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic run_pass(pass_e which, bit gated);
    int start_cycle;
    int flush_cycle;
    int flush_seen;
    bit flushed;
    pass = which;
    stressed = which inside {PASS_STRESS, PASS_FLUSH};
    gate_en <= gated;
    score_ready <= 1'b1;
    reset_dut();
    back_to_back = 0;
    drain_holds = 0;
    start_cycle = cycle;
    flushed = !(which == PASS_FLUSH);
    flush_cycle = cycle + 700 + $urandom_range(0, 200);
    flush_seen = -100;
    while (beat_block < n_blocks) begin
      bit settled;
      @(posedge clk);
      if (cycle - start_cycle > PASS_CYCLES) begin
        $display("ERROR pass %s: watchdog at block %0d beat %0d", which.name(), beat_block,
                 beat_index);
        $display("RESULT: FAIL");
        $finish;
      end
      if (cycle == flush_seen + 1 && q_free !== '1) fail("Q banks not free after the flush");
      if (cycle > flush_seen && cycle <= flush_seen + 10 && score.valid)
        fail("beat after the flush");
      if (flush) begin
        flush <= 1'b0;
        model_reset();
        flush_seen = cycle;
        continue;
      end
      if (!flushed && cycle >= flush_cycle) begin
        flushed = 1;
        flush   <= 1'b1;
        q_rsp   <= '0;
        q_close <= '0;
        $display("tb_att_qk: flush at block %0d beat %0d", beat_block, beat_index);
        continue;
      end

      if (!u_dut.advance) drain_holds++;
      check_score();
      check_no_bubble();
      serve_k();

      // Q for the next command, once its bank is open
      settled = 1;
      if (q_cmd < n_cmds && q_close_done && q_rows_left == 0 && bank_cmd[q_cmd%N_BANKS] != q_cmd)
      begin
        settled = 0;
        if (bank_open(q_cmd) && q_free[q_cmd%N_BANKS]) start_q_command();
      end
      drive_q(settled);
      allocate_blocks();
      drive_head();
      score_ready <= stressed ? $urandom_range(0, 3) != 0 : 1'b1;
    end

    // IDLE GATE
    repeat (10) @(posedge clk);
    gated_edges = 0;
    repeat (IDLE_WINDOW) @(posedge clk);
    if (gated && gated_edges != 0)
      fail($sformatf("gated cell clock ran %0d times idle", gated_edges));
    if (!gated && gated_edges < IDLE_WINDOW - 1) fail("ungated cell clock stopped");
    $display("tb_att_qk: pass %s done, %0d cycles, %0d blocks back to back, %0d drain holds",
             which.name(), cycle - start_cycle, back_to_back, drain_holds);
    if (!stressed && back_to_back < n_blocks / 2) fail("too few blocks back to back");
    if (stressed && drain_holds == 0) fail("no first beat waited for ready");
  endtask

  // LANE VECTORS
  task automatic run_lane();
    int count;
    int sent;
    int received;
    logic [31:0] expected[MAX_LANE];
    acc_t sums[MAX_LANE];
    acc_t carries[MAX_LANE];
    logic [31:0] scales[MAX_LANE];
    $readmemh(LANE_FILE, words);
    if (words[0] !== LANE_MAGIC) $fatal(1, "RESULT: FAIL bad or missing %s", LANE_FILE);
    count = int'(words[1]);
    for (int i = 0; i < count; i++) begin
      sums[i] = {words[2+8*i][7:0], words[3+8*i], words[4+8*i]};
      carries[i] = {words[5+8*i][7:0], words[6+8*i], words[7+8*i]};
      scales[i] = words[8+8*i];
      expected[i] = words[9+8*i];
    end
    sent = 0;
    received = 0;
    lane_advance  <= 1'b1;
    lane_in_valid <= 1'b0;
    while (received < count) begin
      @(posedge clk);
      if (lane_advance && lane_out_valid) begin
        checked++;
        if (lane_t !== expected[received])
          fail($sformatf(
               "lane vector %0d: sum %h carry %h scale %h: got %h, expected %h",
               received,
               sums[received],
               carries[received],
               scales[received],
               lane_t,
               expected[received]
               ));
        received++;
      end
      if (lane_advance) begin
        if (sent < count && $urandom_range(0, 4) != 0) begin
          lane_in_valid <= 1'b1;
          lane_sum <= sums[sent];
          lane_carry <= carries[sent];
          lane_scale <= scale_normalize(scales[sent]);
          sent++;
        end else begin
          lane_in_valid <= 1'b0;
          lane_sum <= acc_t'({$urandom, $urandom, $urandom});
          lane_carry <= acc_t'({$urandom, $urandom, $urandom});
        end
      end
      lane_advance <= $urandom_range(0, 5) != 0;
      if (cycle > 200_000) begin
        $display("ERROR lane: watchdog");
        $display("RESULT: FAIL");
        $finish;
      end
    end
    $display("tb_att_qk: %0d lane vectors", count);
  endtask

  // The count moves between edges, so every process at an edge sees the same value.
  always @(negedge clk) cycle++;

  // STIMULUS
  initial begin
    errors = 0;
    checked = 0;
    cycle = 0;
    rst_n = 1'b0;
    scan_en = 1'b0;
    gate_en = 1'b0;
    flush = 1'b0;
    ctx = '0;
    q_rsp = '0;
    q_close = '0;
    k_head = '0;
    k_rd_data = '0;
    score_ready = 1'b0;
    lane_advance = 1'b0;
    lane_in_valid = 1'b0;
    lane_sum = '0;
    lane_carry = '0;
    lane_scale = '0;
    load_blocks();

    run_pass(PASS_TIMING, 1'b0);
    timing_read = first_read;
    timing_beat = first_beat;
    run_pass(PASS_GATED, 1'b1);
    for (int n = 0; n < n_blocks; n++) begin
      if (first_read[n] - first_read[0] != timing_read[n] - timing_read[0] ||
          first_beat[n] - first_read[0] != timing_beat[n] - timing_read[0])
        fail($sformatf("block %0d: cycles differ with gating", n));
    end
    run_pass(PASS_STRESS, 1'b1);
    run_pass(PASS_FLUSH, 1'b0);
    run_lane();

    $display("tb_att_qk: %0d results checked, %0d errors", checked, errors);
    if (errors == 0 && checked > 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL");
    $finish;
  end

endmodule
