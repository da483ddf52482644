// Softmax unit testbench against the generated block vectors.
module tb_att_smx;
  import mxu_att_pkg::*;

  localparam int TIMEOUT = 1_000_000;
  localparam int MAX_REPORTS = 10;
  localparam int ROWS = G_MAX;
  localparam int TOKENS = BLOCK_TOKENS;
  localparam int GROUPS = BLOCK_TOKENS / SCORES_PER_BEAT;
  localparam int BEATS = ROWS * GROUPS;
  localparam int RECORD_WORDS = 2 + 2 * ROWS * TOKENS + 2 * ROWS + 1;
  localparam int FILE_WORDS = 1 << 16;
  localparam logic [3:0] RECORD_TAG = 4'hB;
  localparam logic [31:0] END_WORD = 32'hE000_0000;
  localparam int FLUSH_BEATS = 10;
  localparam int QUIET_CYCLES = 40;
  localparam int WEIGHT_LATENCY = 11;  // last beat to valid weights
  localparam time PERIOD = 10;

  // RECORD LAYOUT, in words from the start of a block's record
  localparam int AT_MASK = 1;
  localparam int AT_T = 2;
  localparam int AT_RESCALE = AT_T + ROWS * TOKENS;
  localparam int AT_P = AT_RESCALE + ROWS;
  localparam int AT_L = AT_P + ROWS * TOKENS;
  localparam int AT_FLAGS = AT_L + ROWS;

  typedef struct packed {
    logic [3:0] tag;
    logic [7:0] gap;
    logic [3:0] g;
    logic [7:0] q_nan;
    logic [2:0] spare;
    logic       k_nan;
    logic       last;
    logic       first;
    logic       d128;
    logic       bank;
  } header_t;

  typedef struct packed {
    logic [7:0]  l_check;  // rows whose final l is checked
    logic [7:0]  check;    // rows whose weights and rescale are checked
    logic [15:0] mask;
  } mask_word_t;

  typedef struct packed {
    logic [21:0] spare;
    logic        range_flag;
    logic        invalid;
    logic [7:0]  row_nan;
  } flags_word_t;

  logic                        clk;
  logic                        rst_n;
  logic                        flush;
  att_ctx_t      [N_BANKS-1:0] ctx;
  att_score_t                  score;
  logic                        score_ready;
  logic                        pblk_valid;
  att_pblk_t                   pblk;
  logic                        pblk_release;
  att_bank_evt_t               lfin;
  att_rows_t     [N_BANKS-1:0] rows;

  logic          [       31:0] words              [FILE_WORDS];
  string                       file_name;
  int                          block_count;
  int                          expect_pblk        [         $];
  int                          expect_lfin        [         $];
  time                         last_beat_time     [int];
  time                         release_time;
  time                         block_end_time;
  time                         first_start_time;
  int                          started_blocks;
  int                          pv_hold;
  logic                        no_gaps;
  logic                        block_end_bank;
  int                          back_to_back;
  int                          back_to_back_banks;
  int                          ready_waits;
  logic          [N_BANKS-1:0] bank_open;
  logic          [N_BANKS-1:0] rows_frozen;
  att_rows_t     [N_BANKS-1:0] rows_snapshot;
  logic                        discard;
  int                          errors;
  int                          checked_blocks;
  int                          checked_weights;
  int                          checked_rows;
  int                          checked_lfin;
  int                          cycle;

  mxu_att_smx u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_flush       (flush),
      .i_ctx         (ctx),
      .i_score       (score),
      .o_score_ready (score_ready),
      .o_pblk_valid  (pblk_valid),
      .o_pblk        (pblk),
      .i_pblk_release(pblk_release),
      .o_lfin        (lfin),
      .o_rows        (rows)
  );

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = !clk;
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // VECTOR FILES
  // Record words are decoded into whole structs and each task reads only its own fields.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [31:0] word(int block, int offset);
    return words[block*RECORD_WORDS+offset];
  endfunction

  function automatic header_t header(int block);
    return header_t'(word(block, 0));
  endfunction

  function automatic mask_word_t mask_word(int block);
    return mask_word_t'(word(block, AT_MASK));
  endfunction

  function automatic att_blk_t blk_of(int block);
    header_t head;
    mask_word_t masks;
    head = header(block);
    masks = mask_word(block);
    blk_of.bank = head.bank;
    blk_of.d128 = head.d128;
    blk_of.mask = masks.mask;
    blk_of.first = head.first;
    blk_of.last = head.last;
  endfunction

  task automatic load(string path);
    foreach (words[i]) words[i] = END_WORD;
    last_beat_time.delete();
    $readmemh(path, words);
    file_name   = path;
    block_count = 0;
    while (words[block_count*RECORD_WORDS] != END_WORD) begin
      if (header(
              block_count
          ).tag != RECORD_TAG || (block_count + 2) * RECORD_WORDS >= FILE_WORDS) begin
        $display("RESULT: FAIL tb_att_smx %s: bad record %0d", path, block_count);
        $fatal(1);
      end
      block_count++;
    end
    if (block_count == 0) begin
      $display("RESULT: FAIL tb_att_smx %s: no blocks", path);
      $fatal(1);
    end
    $display("%s: %0d blocks", path, block_count);
  endtask

  // DRIVER
  task automatic drive_idle();
    score = att_score_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    score.valid = 1'b0;
  endtask

  task automatic drive_block(int block, int beats);
    header_t head;
    head = header(block);
    while (!score_ready || (head.first && bank_open[head.bank])) begin
      if (!score_ready) ready_waits++;
      drive_idle();
      @(negedge clk);
    end
    if (started_blocks == 0) first_start_time = $time;
    started_blocks++;
    if ($time == block_end_time + PERIOD) begin
      back_to_back++;
      if (head.bank != block_end_bank) back_to_back_banks++;
    end
    if (head.first) begin
      ctx[head.bank].g = head.g;
      bank_open[head.bank] = 1'b1;
      rows_frozen[head.bank] = 1'b0;
    end
    if (!discard) begin
      expect_pblk.push_back(block);
      if (head.last) expect_lfin.push_back(block);
    end
    for (int beat = 0; beat < beats; beat++) begin
      int row;
      int group;
      row = beat / GROUPS;
      group = beat % GROUPS;
      score.valid = 1'b1;
      score.blk = blk_of(block);
      score.row = ROW_SEL_W'(row);
      score.group = 2'(group);
      score.q_nan = head.q_nan[row];
      score.k_nan = head.k_nan;
      for (int i = 0; i < SCORES_PER_BEAT; i++) begin
        score.t[i] = word(block, AT_T + row * TOKENS + group * SCORES_PER_BEAT + i);
      end
      if (beat == BEATS - 1) begin
        last_beat_time[block] = $time;
        block_end_time = $time;
        block_end_bank = head.bank;
      end
      @(negedge clk);
    end
    drive_idle();
  endtask

  task automatic run_blocks();
    for (int block = 0; block < block_count; block++) begin
      if (!no_gaps) repeat (int'(header(block).gap)) @(negedge clk);
      drive_block(block, BEATS);
    end
    while (expect_pblk.size() != 0 || expect_lfin.size() != 0) @(negedge clk);
  endtask

  // CHECKERS
  function automatic void check_pblk(int block);
    string where;
    mask_word_t masks;
    where = $sformatf("%s block %0d", file_name, block);
    masks = mask_word(block);
    checked_blocks++;
    if (pblk.blk !== blk_of(block)) begin
      fail($sformatf("%s: blk %h, expected %h", where, pblk.blk, blk_of(block)));
    end
    for (int row = 0; row < ROWS; row++) begin
      logic [RESCALE_W-1:0] rescale;
      rescale = RESCALE_W'(word(block, AT_RESCALE + row));
      if (!masks.check[row]) continue;
      if (pblk.rescale[row] !== rescale) begin
        fail($sformatf(
             "%s row %0d: rescale %0d, expected %0d", where, row, pblk.rescale[row], rescale));
      end
      for (int j = 0; j < TOKENS; j++) begin
        weight_t p;
        p = P_W'(word(block, AT_P + row * TOKENS + j));
        checked_weights++;
        if (pblk.p[row][j] !== p) begin
          fail($sformatf(
               "%s row %0d token %0d t %h: p %0d, expected %0d",
               where,
               row,
               j,
               word(
                   block, AT_T + row * TOKENS + j
               ),
               pblk.p[row][j],
               p
               ));
        end
      end
    end
    // masked tokens have no weight in any row
    for (int row = 0; row < ROWS; row++) begin
      for (int j = 0; j < TOKENS; j++) begin
        if (!masks.mask[j] && pblk.p[row][j] !== '0) begin
          fail($sformatf("%s row %0d token %0d: masked token with weight", where, row, j));
        end
      end
    end
  endfunction

  function automatic void check_rows(int block);
    string where;
    att_rows_t got;
    header_t head;
    mask_word_t masks;
    flags_word_t flags;
    where = $sformatf("%s block %0d", file_name, block);
    head  = header(block);
    masks = mask_word(block);
    flags = flags_word_t'(word(block, AT_FLAGS));
    got   = rows[head.bank];
    checked_lfin++;
    if (lfin.bank !== head.bank) fail($sformatf("%s: lfin bank %0d", where, lfin.bank));
    for (int row = 0; row < ROWS; row++) begin
      if (!masks.l_check[row]) continue;
      checked_rows++;
      if (got.l[row] !== word(block, AT_L + row)) begin
        fail($sformatf(
             "%s row %0d: l %h, expected %h", where, row, got.l[row], word(block, AT_L + row)));
      end
    end
    if (got.row_nan !== flags.row_nan || got.invalid !== flags.invalid
        || got.range !== flags.range_flag) begin
      fail($sformatf(
           "%s: row_nan %b invalid %b range %b, expected %b %b %b",
           where,
           got.row_nan,
           got.invalid,
           got.range,
           flags.row_nan,
           flags.invalid,
           flags.range_flag
           ));
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Weights are checked when they become valid and released after a random delay.
  initial begin
    logic seen;
    int delay;
    int pick;
    att_pblk_t held;
    seen = 1'b0;
    delay = 0;
    pick = 0;
    pblk_release = 1'b0;
    release_time = 0;
    forever begin
      @(negedge clk);
      cycle++;
      pblk_release = 1'b0;
      if (!rst_n || flush) begin
        seen = 1'b0;
      end else if (!discard) begin
        if (pblk_valid && !seen) begin
          if (expect_pblk.size() == 0) begin
            fail("weights with no block in flight");
          end else begin
            time due;
            check_pblk(expect_pblk[0]);
            due = last_beat_time[expect_pblk[0]] + WEIGHT_LATENCY * PERIOD;
            if (release_time + PERIOD > due) due = release_time + PERIOD;
            if ($time != due) begin
              fail($sformatf(
                   "%s block %0d: weights valid %0t after the last beat",
                   file_name,
                   expect_pblk[0],
                   $time - last_beat_time[expect_pblk[0]]
                   ));
            end
          end
          seen = 1'b1;
          held = pblk;
          pick = $urandom_range(0, 19);
          if (pv_hold >= 0) begin
            delay = pv_hold;
          end else if (pick < 3) begin
            delay = $urandom_range(4, 70);
          end else if (pick < 8) begin
            delay = $urandom_range(1, 3);
          end else begin
            delay = 0;
            pick  = 0;
          end
        end
        if (seen) begin
          if (!pblk_valid || pblk !== held) fail("weights changed before their release");
          if (delay == 0) begin
            pblk_release = 1'b1;
            release_time = $time;
            seen = 1'b0;
            void'(expect_pblk.pop_front());
          end else begin
            delay--;
          end
        end
      end
    end
  end

  // Row state is checked at lfin and then held until the bank's next first block.
  initial begin
    forever begin
      @(negedge clk);
      if (!rst_n) continue;
      if (lfin.valid && !discard) begin
        if (expect_lfin.size() == 0) begin
          fail("lfin with no command in flight");
        end else begin
          int   block;
          logic bank;
          block = expect_lfin.pop_front();
          bank  = header(block).bank;
          check_rows(block);
          bank_open[bank] = 1'b0;
          rows_frozen[bank] = 1'b1;
          rows_snapshot[bank] = rows[bank];
        end
      end
      for (int bank = 0; bank < N_BANKS; bank++) begin
        if (rows_frozen[bank] && rows[bank] !== rows_snapshot[bank]) begin
          fail($sformatf("row state of bank %0d changed after lfin", bank));
          rows_frozen[bank] = 1'b0;
        end
      end
    end
  end

  // A command cut off by a flush leaves no weights, no lfin and a ready unit.
  task automatic flush_test(string dir);
    load({dir, "/smx_rescale.hex"});
    discard = 1'b1;
    drive_block(0, BEATS);
    drive_block(1, FLUSH_BEATS);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    bank_open = '0;
    repeat (QUIET_CYCLES) begin
      if (!score_ready || pblk_valid || lfin.valid) fail("unit not idle after the flush");
      @(negedge clk);
    end
    discard = 1'b0;
  endtask

  // STIMULUS
  initial begin
    string dir;
    string files[$];
    files = '{
        "smx_table.hex",
        "smx_round.hex",
        "smx_range.hex",
        "smx_mask.hex",
        "smx_rescale.hex",
        "smx_ltie.hex",
        "smx_random.hex"
    };
    if (!$value$plusargs("cases=%s", dir)) dir = "dv/att_tests/cases";
    // +pv_hold=N releases every weight block N cycles after it is valid, as pv would
    if (!$value$plusargs("pv_hold=%d", pv_hold)) pv_hold = -1;
    no_gaps = $test$plusargs("no_gaps");
    errors = 0;
    checked_blocks = 0;
    checked_weights = 0;
    checked_rows = 0;
    checked_lfin = 0;
    cycle = 0;
    back_to_back = 0;
    started_blocks = 0;
    first_start_time = 0;
    back_to_back_banks = 0;
    ready_waits = 0;
    block_end_time = 0;
    block_end_bank = 1'b0;
    discard = 1'b0;
    bank_open = '0;
    rows_frozen = '0;
    ctx = '0;
    flush = 1'b0;
    rst_n = 1'b0;
    drive_idle();
    repeat (3) begin
      @(negedge clk);
      if (score_ready || pblk_valid || lfin.valid) fail("outputs active in reset");
    end
    rst_n = 1'b1;

    foreach (files[i]) begin
      load({dir, "/", files[i]});
      run_blocks();
    end
    flush_test(dir);
    load({dir, "/smx_round.hex"});
    run_blocks();

    $display("checked %0d blocks, %0d weights, %0d commands, %0d final sums", checked_blocks,
             checked_weights, checked_lfin, checked_rows);
    $display("%0d blocks back to back, %0d of them after the other bank's block", back_to_back,
             back_to_back_banks);
    $display("%0d blocks started in %0d cycles", started_blocks,
             (block_end_time - first_start_time) / PERIOD + 1);
    if (back_to_back == 0 || back_to_back_banks == 0 || ready_waits == 0) begin
      fail("no back-to-back blocks of two banks, or no cycle without ready");
    end
    if (errors != 0) begin
      $display("RESULT: FAIL tb_att_smx %0d mismatches", errors);
      $fatal(1);
    end
    $display("RESULT: PASS tb_att_smx");
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (TIMEOUT) @(posedge clk);
    $display("RESULT: FAIL tb_att_smx watchdog after %0d cycles", TIMEOUT);
    $fatal(1);
  end

endmodule
