// Top-level FP8 tests: random streams, the generated vectors, gating and format switches.
package mxu_tb_fp_tests_pkg;
  import mxu_pkg::*;
  import mxu_ref_pkg::*;
  import mxu_tb_pkg::*;
  import mxu_tb_tests_pkg::*;
  import mxu_tb_cases_pkg::*;

  localparam addr_t FP_TILE_AREA = 64'h6000_0000;  // FP tile images, 4 KiB apart
  localparam addr_t FP_RESULT_AREA = 64'h6100_0000;
  localparam addr_t CASE_AREA = 64'h6800_0000;  // one 16 KiB block per vector case
  localparam addr_t FP_IMAGE_AREA = 64'h6010_0000;  // one image per random load, 4 KiB apart
  localparam fmt_e FP_FMTS[2] = '{FMT_E4M3, FMT_E5M2};
  // FP8 bytes that are rarely NaN or infinity in either format
  function automatic logic [7:0] fp_byte(int special_per_mille);
    logic [7:0] value = 8'($urandom);
    while ((value & 8'h7C) == 8'h7C && $urandom_range(
        999, 0
    ) >= special_per_mille) begin
      value = 8'($urandom);
    end
    return value;
  endfunction

  function automatic row_data_t fp_row(int special_per_mille);
    row_data_t d;
    for (int n = 0; n < ROW_BYTES; n++) d[8*n+:8] = fp_byte(special_per_mille);
    return d;
  endfunction

  // Finite and nonzero in both FP8 formats
  function automatic row_data_t nonzero_fp_row();
    row_data_t d;
    for (int n = 0; n < ROW_BYTES; n++) begin
      logic [7:0] value = fp_byte(0);
      while ((value & 8'h7F) == 8'h00) value = fp_byte(0);
      d[8*n+:8] = value;
    end
    return d;
  endfunction

  // Finite FP32 words of moderate size
  function automatic row_data_t fp32_row();
    row_data_t d;
    for (int j = 0; j < WORDS; j++) begin
      logic [31:0] word = $urandom;
      word[30:23] = 8'($urandom_range(160, 90));
      d[WORD_W*j+:WORD_W] = word;
    end
    return d;
  endfunction

  // SHARED FP TEST BASE
  virtual class mxu_fp_base_test extends mxu_tb_base_test;
    result_t results_at[int];  // result port by cycle
    id_t first_ids[int];  // id of the first issue by program number
    int dones_at[id_t];  // last memory-done cycle by id
    int images;  // random tile images written so far

    function new(mxu_tb_env env, string name);
      super.new(env, name);
    endfunction

    task watch_results();
      fork
        forever begin
          @(env.tick);
          if (env.s_result_valid) results_at[env.cycle] = env.s_result;
          if (env.s_issued_op != null && !first_ids.exists(env.s_issued_op.number)) begin
            first_ids[env.s_issued_op.number] = env.s_issued_id;
          end
          if (env.s_done_valid) dones_at[env.s_done.id] = env.cycle;
        end
      join_none
    endtask

    // Result of a READC or CSRR by program number, after it issued
    function bit result_of(int number, output row_data_t data);
      int cycle;
      data = '0;
      if (!env.issue_of.exists(number)) return 1'b0;
      cycle = env.issue_of[number] + ISSUE_TO_RESULT;
      if (!results_at.exists(cycle)) return 1'b0;
      data = results_at[cycle].data;
      return 1'b1;
    endfunction

    // Id of the first issue, which a replay does not keep
    function bit id_of(int number, output id_t id);
      id = '0;
      if (!first_ids.exists(number)) return 1'b0;
      id = first_ids[number];
      return 1'b1;
    endfunction

    function void load_rows(int tile, addr_t base, row_data_t rows[ROWS]);
      env.load_tile(tile, base, rows);
    endfunction

    // Every image gets its own address. The LOADs are queued before any of them issues, so a
    // reload of a tile from its first address would bring the last image written there.
    function void load_fp_tile(int tile, int special_per_mille);
      row_data_t rows[ROWS];
      foreach (rows[r]) rows[r] = (tile >= N_IN_TILES) ? fp32_row() : fp_row(special_per_mille);
      load_rows(tile, FP_IMAGE_AREA + addr_t'(images) * 64'h1000, rows);
      images++;
      if (FP_IMAGE_AREA + addr_t'(images) * 64'h1000 > FP_RESULT_AREA) fail("FP image area is full");
    endfunction

    function void read_all(int c, ref int numbers[$]);
      for (int r = 0; r < ROWS; r++) numbers.push_back(env.push(mk_readc(c, r)));
    endfunction

    function void require_gaps(int numbers[$], string what);
      for (int n = 1; n < numbers.size(); n++) begin
        int gap;
        if (!env.issue_of.exists(numbers[n]) || !env.issue_of.exists(numbers[n-1])) begin
          fail($sformatf("%s: MMA %0d did not issue", what, n));
          return;
        end
        gap = env.issue_of[numbers[n]] - env.issue_of[numbers[n-1]];
        require(gap == STEPS, $sformatf(
                "%s: MMA %0d issued %0d cycles after the one before", what, n, gap));
      end
    endfunction
  endclass

  // RANDOM FP8 STREAM
  class fp_random_test extends mxu_fp_base_test;
    int ops;

    function new(mxu_tb_env env, string name, int ops);
      super.new(env, name);
      this.ops = ops;
    endfunction

    task body();
      int readc_count = 0;
      int store_count = 0;
      env.cfg.gap_pct       = 10;
      env.cfg.req_ready_pct = 80;
      for (int t = 0; t < N_TILES; t++) load_fp_tile(t, 20);
      settle();

      for (int n = 0; n < ops; n++) begin
        int pick = $urandom_range(99, 0);
        if (pick < 55) begin
          fmt_e fmt = ($urandom_range(
              9, 0
          ) == 0) ? FMT_INT8 : (($urandom_range(
              1, 0
          ) != 0) ? FMT_E4M3 : FMT_E5M2);
          void'(env.push(
              mk_mma(
                  $urandom_range(
                      3, 0
                  ),
                  $urandom_range(
                      7, 0
                  ),
                  $urandom_range(
                      7, 0
                  ),
                  fmt,
                  1'($urandom),
                  1'($urandom))
          ));
        end else if (pick < 72) begin
          void'(env.push(mk_readc($urandom_range(3, 0), $urandom_range(15, 0))));
          readc_count++;
        end else if (pick < 80) begin
          int c = $urandom_range(3, 0);
          void'(env.push(
              mk_store(N_IN_TILES + c, FP_RESULT_AREA + addr_t'(store_count) * 64'h400)
          ));
          store_count++;
        end else if (pick < 88) begin
          load_fp_tile($urandom_range(7, 0), 20);
        end else if (pick < 92) begin
          load_fp_tile(N_IN_TILES + $urandom_range(3, 0), 0);
        end else if (pick < 96) begin
          void'(env.push(mk_csrr(CSR_FFLAGS)));
        end else if (pick < 98) begin
          void'(env.push(mk_csrw(CSR_FFLAGS, csr_data_t'($urandom_range(7, 0)))));
        end else begin
          void'(env.push(mk_zero($urandom_range(3, 0))));
        end
      end
      settle();
      env.sb.compare_memory();
      require(env.sb.results >= readc_count, $sformatf(
              "%0d results for %0d READC", env.sb.results, readc_count));
      require_compared(store_count * ROWS);
    endtask
  endclass

  // EVERY VECTOR CASE THROUGH THE UNIT
  class fp_vectors_test extends mxu_fp_base_test;
    function new(mxu_tb_env env);
      super.new(env, "fp_vectors");
    endfunction

    task body();
      string dir;
      mma_case_t cases[$];
      int flag_reads[$];
      int total = 0;

      if (!$value$plusargs("cases=%s", dir)) dir = "dv/tests/cases";
      watch_results();

      for (int f = 0; f < CASE_FILES; f++) begin
        string path = {dir, "/", CASE_FILE_NAMES[f]};
        cases.delete();
        flag_reads.delete();
        if (!read_cases(path, cases)) begin
          fail($sformatf("cannot read %s", path));
          return;
        end
        require(cases.size() >= 10, $sformatf("%s holds %0d cases", path, cases.size()));

        foreach (cases[n]) begin
          addr_t block = CASE_AREA + addr_t'(64'(total + n)) * 64'h4000;
          int a_tile = n % N_IN_TILES;
          int b_tile = (n + 1 + n / N_IN_TILES) % N_IN_TILES;
          int c = n % N_C_TILES;
          if (b_tile == a_tile) b_tile = (a_tile + 1) % N_IN_TILES;
          load_rows(a_tile, block, cases[n].a_rows);
          load_rows(b_tile, block + 64'h400, cases[n].b_rows);
          load_rows(N_IN_TILES + c, block + 64'h800, cases[n].c_rows);
          void'(env.push(mk_csrw(CSR_FFLAGS, '0)));
          void'(env.push(
              mk_mma(c, a_tile, b_tile, cases[n].fmt, cases[n].a_signed, cases[n].b_signed)
          ));
          void'(env.push(mk_store(N_IN_TILES + c, block + 64'hC00)));
          flag_reads.push_back(env.push(mk_csrr(CSR_FFLAGS)));
          if (n % 8 == 7) settle();
        end
        settle();

        // compare with the file, independently of the model
        foreach (cases[n]) begin
          addr_t block = CASE_AREA + addr_t'(64'(total + n)) * 64'h4000;
          row_data_t flags;
          for (int r = 0; r < ROWS; r++) begin
            row_data_t seen = env.lsu.read_row(block + 64'hC00 + addr_t'(r * ROW_BYTES));
            if (seen != cases[n].d_rows[r]) begin
              for (int j = 0; j < WORDS; j++) begin
                if (seen[WORD_W*j+:WORD_W] != cases[n].d_rows[r][WORD_W*j+:WORD_W]) begin
                  fail($sformatf(
                       "%s C[%0d][%0d] is 0x%08h, the vector file says 0x%08h",
                       cases[n].name,
                       r,
                       j,
                       seen[WORD_W*j+:WORD_W],
                       cases[n].d_rows[r][WORD_W*j+:WORD_W]
                       ));
                  break;
                end
              end
            end
          end
          if (!result_of(flag_reads[n], flags)) begin
            fail($sformatf("%s: no FFLAGS result", cases[n].name));
          end else begin
            require(
                flags[2:0] == {cases[n].flags.invalid, cases[n].flags.overflow,
                                   cases[n].flags.inexact},
                $sformatf(
                "%s: FFLAGS 0x%0h, the vector file says NV %0d OF %0d NX %0d",
                cases[n].name,
                flags[2:0],
                cases[n].flags.invalid,
                cases[n].flags.overflow,
                cases[n].flags.inexact
                ));
          end
        end
        $display("%s: %0d cases replayed", path, cases.size());
        total += cases.size();
      end
      env.sb.compare_memory();
      require_compared(total * ROWS);
    endtask
  endclass

  // ZERO FIRST K-SLICE AFTER A NONZERO OP, GATING OFF AND ON
  class fp_gating_test extends mxu_fp_base_test;
    function new(mxu_tb_env env);
      super.new(env, "fp_gating");
    endfunction

    function int issue_offset(int number, int start);
      return env.issue_of.exists(number) ? env.issue_of[number] - start : -1;
    endfunction

    // One pass over both FP formats, returning the MMA numbers and the READC numbers, and
    // the issue cycle of every MMA and READC and every result cycle, counted from the
    // issue of the first MMA
    task gating_pass(bit gate, ref int mmas[$], ref int reads[$], ref int issues[$],
                     ref int reports[$]);
      int start;
      void'(env.push(mk_csrw(CSR_CFG, csr_data_t'(gate))));
      for (int c = 0; c < N_C_TILES; c++) void'(env.push(mk_zero(c)));
      settle();
      env.gate.clear();
      // A tile 5 and B tile 4 have a zero first K-slice
      foreach (FP_FMTS[f]) begin
        mmas.push_back(env.push(mk_mma(0, 6, 7, FP_FMTS[f])));
        mmas.push_back(env.push(mk_mma(1, 5, 7, FP_FMTS[f])));
        mmas.push_back(env.push(mk_mma(2, 6, 7, FP_FMTS[f])));
        mmas.push_back(env.push(mk_mma(3, 6, 4, FP_FMTS[f])));
        mmas.push_back(env.push(mk_mma(3, 5, 4, FP_FMTS[f])));
      end
      for (int c = 0; c < N_C_TILES; c++) read_all(c, reads);
      settle();
      check_gates($sformatf("gating %0d", gate), gate);

      start = env.issue_of.exists(mmas[0]) ? env.issue_of[mmas[0]] : env.cycle;
      foreach (mmas[n]) issues.push_back(issue_offset(mmas[n], start));
      foreach (reads[n]) issues.push_back(issue_offset(reads[n], start));
      foreach (results_at[cycle]) if (cycle >= start) reports.push_back(cycle - start);
    endtask

    task body();
      row_data_t rows[ROWS];
      int mmas_off[$];
      int mmas_on[$];
      int reads_off[$];
      int reads_on[$];
      int issues_off[$];
      int issues_on[$];
      int reports_off[$];
      int reports_on[$];

      env.gate.enabled = 1'b1;
      watch_results();
      foreach (rows[r]) begin
        rows[r] = fp_row(0);
        rows[r][SLICE_W-1:0] = '0;
      end
      load_rows(5, FP_TILE_AREA + 64'h5000, rows);
      foreach (rows[r]) begin
        rows[r] = fp_row(0);
        rows[r][SLICE_W-1:0] = '0;
      end
      load_rows(4, FP_TILE_AREA + 64'h4000, rows);
      foreach (rows[r]) rows[r] = nonzero_fp_row();
      load_rows(6, FP_TILE_AREA + 64'h6000, rows);
      foreach (rows[r]) rows[r] = nonzero_fp_row();
      load_rows(7, FP_TILE_AREA + 64'h7000, rows);
      settle();

      gating_pass(1'b0, mmas_off, reads_off, issues_off, reports_off);
      gating_pass(1'b1, mmas_on, reads_on, issues_on, reports_on);
      require_gaps(mmas_off, "gating off");
      require_gaps(mmas_on, "gating on");

      // cycle counts equal with gating on and off
      require(reports_off.size() == reads_off.size(), $sformatf(
              "gating off: %0d result cycles for %0d READCs",
              reports_off.size(),
              reads_off.size()
              ));
      foreach (issues_off[n]) begin
        require(issues_off[n] >= 0 && issues_on[n] == issues_off[n], $sformatf(
                "op %0d of the pass issued at +%0d with gating off and at +%0d with gating on",
                n, issues_off[n], issues_on[n]));
      end
      require(reports_on == reports_off, "result cycles differ with gating on");
      $display("gating off and on: %0d issue cycles and %0d result cycles compared",
               issues_off.size(), reports_off.size());

      // results equal with gating on and off, besides the model comparison
      foreach (reads_off[n]) begin
        row_data_t off;
        row_data_t on;
        bit got_off = result_of(reads_off[n], off);
        bit got_on = result_of(reads_on[n], on);
        require(got_off && got_on && off == on, $sformatf(
                "C%0d row %0d differs with gating on", n / ROWS, n % ROWS));
      end
      void'(env.push(mk_csrw(CSR_CFG, '0)));
    endtask
  endclass

  // INT TO FP TO INT ON ONE C IN THE MIDDLE OF A CHAIN
  class fp_format_switch_test extends mxu_fp_base_test;
    function new(mxu_tb_env env);
      super.new(env, "fp_format_switch");
    endfunction

    task run_sequence(bit signed_ops, string what);
      int mmas [$];
      int reads[$];
      void'(env.push(mk_zero(2)));
      settle();
      mmas.push_back(env.push(mk_mma(2, 0, 1, FMT_INT8, signed_ops, signed_ops)));
      mmas.push_back(env.push(mk_mma(2, 1, 0, FMT_INT8, signed_ops, 1'b0)));
      mmas.push_back(env.push(mk_mma(2, 2, 3, FMT_E4M3)));
      mmas.push_back(env.push(mk_mma(2, 3, 2, FMT_E5M2)));
      mmas.push_back(env.push(mk_mma(2, 0, 1, FMT_INT4, signed_ops, signed_ops)));
      mmas.push_back(env.push(mk_mma(2, 1, 1, FMT_INT4, 1'b0, signed_ops)));
      mmas.push_back(env.push(mk_mma(2, 2, 2, FMT_E4M3)));
      mmas.push_back(env.push(mk_mma(2, 0, 0, FMT_INT8, signed_ops, signed_ops)));
      read_all(2, reads);
      void'(env.push(mk_store(10, FP_RESULT_AREA + (signed_ops ? 64'h8000 : 64'h9000))));
      void'(env.push(mk_csrr(CSR_FFLAGS)));
      settle();
      require_gaps(mmas, what);
      foreach (reads[n]) begin
        row_data_t data;
        require(result_of(reads[n], data), $sformatf("%s: no READC result for row %0d", what, n));
      end
    endtask

    task body();
      row_data_t rows[ROWS];
      watch_results();

      // small unsigned INT sums are FP32 subnormals, so the FP ops see finite C
      foreach (rows[r]) rows[r] = rand_row() & {ROW_BYTES{8'h0F}};
      load_rows(0, FP_TILE_AREA, rows);
      foreach (rows[r]) rows[r] = rand_row() & {ROW_BYTES{8'h07}};
      load_rows(1, FP_TILE_AREA + 64'h1000, rows);
      load_fp_tile(2, 0);
      load_fp_tile(3, 0);
      settle();

      run_sequence(1'b0, "unsigned INT");
      run_sequence(1'b1, "signed INT");
      env.sb.compare_memory();
      require_compared(2 * ROWS);
    endtask
  endclass

endpackage
