// Top-level corner tests of the integer digits, chain breaks, row 15 faults and result latency.
package mxu_tb_corner_tests_pkg;
  import mxu_pkg::*;
  import mxu_ref_pkg::*;
  import mxu_tb_pkg::*;
  import mxu_tb_tests_pkg::*;
  import mxu_tb_fp_tests_pkg::*;

  localparam addr_t CORNER_AREA = 64'h8000_0000;  // tile images, 4 KiB apart
  localparam addr_t CORNER_RESULT_AREA = 64'h8100_0000;
  localparam logic [31:0] NEAR_WRAP_UP = 32'h7FFF_FFF0;
  localparam logic [31:0] NEAR_WRAP_DOWN = 32'h8000_0005;
  localparam int MIN_CHANGED_WORDS = 12;  // of the 16 words of the last C row

  // SHARED CORNER TEST BASE
  virtual class mxu_corner_base_test extends mxu_fp_base_test;
    function new(mxu_tb_env env, string name);
      super.new(env, name);
    endfunction

    function addr_t image(int tile);
      return CORNER_AREA + addr_t'(tile) * 64'h1000;
    endfunction

    function void fill_tile(int tile, logic [7:0] value);
      row_data_t rows[ROWS];
      foreach (rows[r]) rows[r] = {ROW_BYTES{value}};
      load_rows(tile, image(tile), rows);
    endfunction

    function void require_results(int numbers[$], string what);
      foreach (numbers[n]) begin
        row_data_t data;
        require(result_of(numbers[n], data), $sformatf("%s: no result for READC %0d", what, n));
      end
    endfunction
  endclass

  // BOOTH'S MOST NEGATIVE DIGIT
  class corner_booth_min_test extends mxu_corner_base_test;
    function new(mxu_tb_env env);
      super.new(env, "corner_booth_min");
    endfunction

    // Sum over all K of the products of two elements that hold their most negative code
    function logic [31:0] min_sum(fmt_e fmt, bit a_signed, bit b_signed);
      int a = (fmt == FMT_INT4) ? (a_signed ? -8 : 8) : (a_signed ? -128 : 128);
      int b = (fmt == FMT_INT4) ? (b_signed ? -8 : 8) : (b_signed ? -128 : 128);
      int k = (fmt == FMT_INT4) ? 2 * ROW_BYTES : ROW_BYTES;
      return 32'(k * a * b);
    endfunction

    // C rows alternate between words just below 2^31 and just above it, so every sum wraps.
    function logic [31:0] c_word(int r);
      return (r % 2 == 0) ? NEAR_WRAP_UP : NEAR_WRAP_DOWN;
    endfunction

    function void load_near_wrap(int c);
      row_data_t rows[ROWS];
      foreach (rows[r]) rows[r] = {WORDS{c_word(r)}};
      load_rows(N_IN_TILES + c, image(N_IN_TILES + c), rows);
    endfunction

    // Every word of every READC row against the closed form, apart from the model
    function void check_rows(int reads[$], logic [31:0] sums[ROWS], string what);
      foreach (reads[r]) begin
        row_data_t data;
        if (!result_of(reads[r], data)) begin
          fail($sformatf("%s: no result for row %0d", what, r));
          continue;
        end
        for (int j = 0; j < WORDS; j++) begin
          require(data[WORD_W*j+:WORD_W] == sums[r], $sformatf(
                  "%s: C[%0d][%0d] is 0x%08h, expected 0x%08h",
                  what,
                  r,
                  j,
                  data[WORD_W*j+:WORD_W],
                  sums[r]
                  ));
        end
      end
    endfunction

    // One op on each C tile, every signedness of one format
    task run_signs(fmt_e fmt, int a_tile, int b_tile);
      int reads[N_C_TILES][$];
      for (int c = 0; c < N_C_TILES; c++) load_near_wrap(c);
      for (int c = 0; c < N_C_TILES; c++) begin
        void'(env.push(mk_mma(c, a_tile, b_tile, fmt, 1'(c / 2), 1'(c % 2))));
      end
      for (int c = 0; c < N_C_TILES; c++) read_all(c, reads[c]);
      settle();

      for (int c = 0; c < N_C_TILES; c++) begin
        logic [31:0] sums[ROWS];
        string what = $sformatf("%s A %s B %s", fmt.name(), (c / 2) != 0 ? "signed" : "unsigned",
                                (c % 2) != 0 ? "signed" : "unsigned");
        foreach (sums[r]) sums[r] = c_word(r) + min_sum(fmt, 1'(c / 2), 1'(c % 2));
        require_c_known(c, what);
        check_rows(reads[c], sums, what);
      end
    endtask

    task body();
      int mmas[$];
      int reads[$];
      logic [31:0] sums[ROWS];
      watch_results();

      // A = B = -128 in every byte, and -8 in every nibble
      fill_tile(0, 8'h80);
      fill_tile(1, 8'h80);
      fill_tile(2, 8'h88);
      fill_tile(3, 8'h88);
      settle();

      run_signs(FMT_INT8, 0, 1);
      run_signs(FMT_INT4, 2, 3);

      // A chain on C0 that changes signedness at every op and format twice
      load_near_wrap(0);
      settle();
      mmas.push_back(env.push(mk_mma(0, 0, 1, FMT_INT8, 1, 1)));
      mmas.push_back(env.push(mk_mma(0, 1, 0, FMT_INT8, 0, 1)));
      mmas.push_back(env.push(mk_mma(0, 0, 1, FMT_INT8, 1, 0)));
      mmas.push_back(env.push(mk_mma(0, 2, 3, FMT_INT4, 0, 0)));
      mmas.push_back(env.push(mk_mma(0, 3, 2, FMT_INT4, 1, 1)));
      mmas.push_back(env.push(mk_mma(0, 0, 0, FMT_INT8, 1, 1)));
      read_all(0, reads);
      settle();
      require_gaps(mmas, "chain of most negative digits");
      foreach (sums[r]) begin
        sums[r] = c_word(r) + min_sum(FMT_INT8, 1, 1) + min_sum(FMT_INT8, 0, 1) +
            min_sum(FMT_INT8, 1, 0) + min_sum(FMT_INT4, 0, 0) + min_sum(FMT_INT4, 1, 1) +
            min_sum(FMT_INT8, 1, 1);
      end
      require_c_known(0, "chain");
      check_rows(reads, sums, "chain");
    endtask
  endclass

  // FORMAT SWITCH IN THE MIDDLE OF AN INT CHAIN
  class corner_chain_switch_test extends mxu_corner_base_test;
    function new(mxu_tb_env env);
      super.new(env, "corner_chain_switch");
    endfunction

    task run_sequence(int c, fmt_e formats[$], string what);
      int mmas [$];
      int reads[$];
      env.load_random_tile(N_IN_TILES + c, image(N_IN_TILES + c));
      settle();
      foreach (formats[n]) begin
        mmas.push_back(env.push(
                       mk_mma(c, n % 4, (n + 1) % 4, formats[n], 1'($urandom), 1'($urandom))));
      end
      read_all(c, reads);
      settle();
      require_gaps(mmas, what);
      require_c_known(c, what);
      require_results(reads, what);
    endtask

    task body();
      watch_results();
      for (int t = 0; t < 4; t++) env.load_random_tile(t, image(t));
      settle();

      run_sequence(1, '{FMT_INT8, FMT_INT8, FMT_INT4, FMT_INT4, FMT_INT8, FMT_INT8},
                   "INT8 chain to INT4 chain to INT8 chain");
      run_sequence(2, '{FMT_INT4, FMT_INT8, FMT_INT4, FMT_INT8, FMT_INT4},
                   "switch at every op");
      run_sequence(3, '{FMT_INT8, FMT_INT8, FMT_INT8, FMT_E4M3, FMT_INT8, FMT_INT8},
                   "INT8 chain broken by one E4M3 op");
    endtask
  endclass

  // FAULT ON ROW 15 WITH DEPENDENT OPS QUEUED
  class corner_fault_row15_test extends mxu_corner_base_test;
    int number_of_id[id_t];  // program number of each issued id
    int done_cycles[int][$];  // done reports of each program number
    bit done_faults[int][$];
    int done_rows[int][$];
    int fault_cycle;  // first fault response of the current run

    function new(mxu_tb_env env);
      super.new(env, "corner_fault_row15");
    endfunction

    task watch_reports();
      fork
        forever begin
          @(env.tick);
          if (env.s_issued_op != null) number_of_id[env.s_issued_id] = env.s_issued_op.number;
          if (env.s_done_valid && number_of_id.exists(env.s_done.id)) begin
            int number = number_of_id[env.s_done.id];
            done_cycles[number].push_back(env.cycle);
            done_faults[number].push_back(env.s_done.fault);
            done_rows[number].push_back(int'(env.s_done.row));
          end
          if (fault_cycle < 0 && env.sb.freeze_cycle >= 0) fault_cycle = env.sb.freeze_cycle;
        end
      join_none
    endtask

    // One run: a LOAD into the tile faults on row 15, with ops that read the tile queued behind
    // it and an unrelated LOAD last. Row 15 answers last when last_row is set, so the faulted
    // done report comes right after the fault response.
    task run(int tile, bit last_row, int cause, string what);
      addr_t base = image(tile) + (last_row ? 64'h10_0000 : 64'h0);
      addr_t row15 = base + addr_t'(15 * ROW_BYTES);
      addr_t store_base = CORNER_RESULT_AREA + addr_t'(tile) * 64'h1000 +
          (last_row ? 64'h400 : 64'h0);
      bit c_target = tile >= N_IN_TILES;
      int c = tile - N_IN_TILES;
      int load;
      int restart;
      int info;
      int readers[$];
      int reads[$];
      int traps = env.trap_cycles.size();
      int clean_done;
      id_t first_id;
      row_data_t data;

      fault_cycle = -1;
      env.lsu.add_fault(row15, cause_t'(cause));
      if (last_row) env.lsu.latency_once[row15] = 45;
      env.load_random_tile(tile, base);
      load = env.core.numbers - 1;
      if (c_target) begin
        readers.push_back(env.push(mk_readc(c, 15)));
        readers.push_back(env.push(mk_mma(c, 2, 3, FMT_INT8, 1, 1)));
      end else begin
        readers.push_back(env.push(mk_mma(1, tile, 2, FMT_INT8, 1, 0)));
        readers.push_back(env.push(mk_mma(2, 3, tile, FMT_INT4, 0, 1)));
      end
      readers.push_back(env.push(mk_store(tile, store_base)));
      void'(env.push(mk_load(5, image(5))));
      if (c_target) begin
        read_all(c, reads);
      end else begin
        read_all(1, reads);
        read_all(2, reads);
      end
      settle();
      restart = env.push(mk_csrr(CSR_RESTART));
      info    = env.push(mk_csrr(CSR_FAULT_INFO));
      settle();

      require(env.trap_cycles.size() == traps + 1, $sformatf(
              "%s: %0d traps, expected 1", what, env.trap_cycles.size() - traps));
      require(done_cycles.exists(load) && done_cycles[load].size() == 2, $sformatf(
              "%s: the LOAD did not report done twice", what));
      if (!done_cycles.exists(load) || done_cycles[load].size() != 2) return;
      require(done_faults[load][0] && done_rows[load][0] == 15, $sformatf(
              "%s: first done report fault %0d row %0d, expected a fault on row 15",
              what,
              done_faults[load][0],
              done_rows[load][0]
              ));
      require(!done_faults[load][1], $sformatf("%s: the replayed LOAD faulted", what));
      clean_done = done_cycles[load][1];
      $display("%s: fault response %0d, faulted done %0d, trap %0d, replay done %0d", what,
               fault_cycle, done_cycles[load][0], env.trap_cycles[$], clean_done);

      // Each reader of the tile must wait for the replay, which writes row 15.
      foreach (readers[n]) begin
        int number = readers[n];
        int issue = env.issue_of.exists(number) ? env.issue_of[number] : -1;
        $display("%s: reader %0d issued in %0d", what, n, issue);
        require(issue > clean_done, $sformatf(
                "%s: reader %0d of the tile issued in cycle %0d, the replayed LOAD was done in %0d",
                what,
                n,
                issue,
                clean_done
                ));
      end

      // registers against the specification, apart from the model
      void'(id_of(load, first_id));
      require(result_of(restart, data) && data[CSR_W-1:0] == 32'd15, $sformatf(
              "%s: RESTART 0x%0h, expected 15", what, data[CSR_W-1:0]));
      require(result_of(info, data) &&
                  data[CSR_W-1:0] == {12'h0, 4'(cause), 2'b00, 1'b1, 1'b0, 4'(tile), first_id},
              $sformatf(
              "%s: FAULT_INFO 0x%08h, expected id 0x%02h tile %0d cause %0d",
              what,
              data[CSR_W-1:0],
              first_id,
              tile,
              cause
              ));

      if (c_target) begin
        require_c_known(c, what);
      end else begin
        require_c_known(1, what);
        require_c_known(2, what);
      end
      require_results(reads, what);
      for (int r = 0; r < ROWS; r++) begin
        row_data_t known;
        void'(env.model.mem_read_mask(store_base + addr_t'(r * ROW_BYTES), known));
        require(known == '1, $sformatf("%s: the model does not know stored row %0d", what, r));
      end
    endtask

    task body();
      watch_results();
      watch_reports();
      for (int t = 0; t < N_TILES; t++) env.load_random_tile(t, image(t));
      settle();
      run(0, 1'b0, 5, "input tile, row 15 at random latency");
      run(0, 1'b1, 11, "input tile, row 15 answered last");
      run(N_IN_TILES + 1, 1'b0, 3, "C tile, row 15 at random latency");
      run(N_IN_TILES + 1, 1'b1, 14, "C tile, row 15 answered last");
    endtask
  endclass

  // C READABLE AT T+22 WITH DATA THAT CHANGES
  class corner_latency_data_test extends mxu_corner_base_test;
    function new(mxu_tb_env env);
      super.new(env, "corner_latency_data");
    endfunction

    task measure(fmt_e fmt, bit readc, int index);
      bit fp = fmt == FMT_E4M3 || fmt == FMT_E5M2;
      row_data_t rows[ROWS];
      row_data_t loaded_last;
      row_data_t known;
      row_data_t data;
      addr_t store_base = CORNER_RESULT_AREA + addr_t'(index) * 64'h400;
      string what = $sformatf("%s %s", fmt.name(), readc ? "READC" : "STORE");
      int mma;
      int reader;
      int mma_cycle;
      int reader_cycle;
      int changed = 0;

      // finite operands and a fresh C, so that a row read before its write-back differs
      foreach (rows[r]) rows[r] = fp ? fp_row(0) : rand_row();
      load_rows(0, image(0) + addr_t'(index) * 64'h1_0000, rows);
      foreach (rows[r]) rows[r] = fp ? fp_row(0) : rand_row();
      load_rows(1, image(1) + addr_t'(index) * 64'h1_0000, rows);
      foreach (rows[r]) rows[r] = fp ? fp32_row() : rand_row();
      loaded_last = rows[ROWS-1];
      load_rows(N_IN_TILES, image(N_IN_TILES) + addr_t'(index) * 64'h1_0000, rows);
      settle();

      mma = env.push(mk_mma(0, 0, 1, fmt, 1'($urandom), 1'($urandom)));
      reader = env.push(readc ? mk_readc(0, ROWS - 1) : mk_store(N_IN_TILES, store_base));
      env.wait_issue(mma, mma_cycle);
      env.wait_issue(reader, reader_cycle);
      settle();
      $display("%s: MMA issue %0d, reader issue %0d", what, mma_cycle, reader_cycle);
      require(reader_cycle - mma_cycle == MMA_TO_C_READABLE, $sformatf(
              "%s issued %0d cycles after the MMA, expected %0d",
              what,
              reader_cycle - mma_cycle,
              MMA_TO_C_READABLE
              ));

      require_c_known(0, what);
      data = env.model.get_row_mask(N_IN_TILES, ROWS - 1, known);
      for (int j = 0; j < WORDS; j++) begin
        if (data[WORD_W*j+:WORD_W] != loaded_last[WORD_W*j+:WORD_W]) changed++;
      end
      require(changed >= MIN_CHANGED_WORDS, $sformatf(
              "%s: the MMA changed only %0d words of the last C row", what, changed));
      if (readc) begin
        require(result_of(reader, data) && data == env.model.get_row_mask(
                N_IN_TILES, ROWS - 1, known), $sformatf("%s: row 15 differs from the model", what));
      end else begin
        for (int r = 0; r < ROWS; r++) begin
          void'(env.model.mem_read_mask(store_base + addr_t'(r * ROW_BYTES), known));
          require(known == '1, $sformatf("%s: the model does not know stored row %0d", what, r));
        end
      end
    endtask

    task body();
      int index = 0;
      watch_results();
      foreach (ALL_FMTS[f]) begin
        measure(ALL_FMTS[f], 1'b1, index++);
        measure(ALL_FMTS[f], 1'b0, index++);
      end
      env.sb.compare_memory();
    endtask
  endclass

endpackage
