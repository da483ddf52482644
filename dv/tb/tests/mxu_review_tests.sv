// Top-level tests of design review cases that the older tests reach only by chance.
package mxu_tb_review_tests_pkg;
  import mxu_pkg::*;
  import mxu_ref_pkg::*;
  import mxu_tb_pkg::*;
  import mxu_tb_tests_pkg::*;
  import mxu_tb_fp_tests_pkg::*;

  localparam addr_t REVIEW_AREA = 64'h9000_0000;  // tile images, 4 KiB apart
  localparam addr_t STREAM_AREA = 64'h9800_0000;  // 1 KiB per streamed tile
  localparam int SLOW = 60;  // row latency that keeps a memory op open behind the ops after it
  localparam int STREAM_LATENCY = 20;
  localparam int STREAM_LOOPS = 16;
  localparam int READ_STREAM = 48;  // READCs behind each LOAD of a C tile

  // SHARED
  virtual class review_test extends mxu_fp_base_test;
    int first_issue[int];  // by program number
    int first_done[int];
    int number_of[id_t];  // program number of the op last issued with the id
    int images;

    function new(mxu_tb_env env, string name);
      super.new(env, name);
    endfunction

    task monitor();
      forever begin
        @(env.tick);
        if (env.s_issued_op != null) begin
          int number = env.s_issued_op.number;
          if (!first_issue.exists(number)) first_issue[number] = env.cycle;
          number_of[env.s_issued_id] = number;
        end
        if (env.s_done_valid && number_of.exists(env.s_done.id)) begin
          int number = number_of[env.s_done.id];
          if (!first_done.exists(number)) first_done[number] = env.cycle;
        end
      end
    endtask

    task start();
      watch_results();
      fork
        monitor();
      join_none
    endtask

    function addr_t next_image();
      images++;
      return REVIEW_AREA + addr_t'(images) * 64'h1000;
    endfunction

    // Returns the program number of the LOAD
    function int load_image(int tile, row_data_t rows[ROWS], int latency = 0);
      addr_t base = next_image();
      if (latency > 0) begin
        for (int r = 0; r < ROWS; r++) env.lsu.latency_once[base+addr_t'(r*ROW_BYTES)] = latency;
      end
      env.load_tile(tile, base, rows);
      return env.core.numbers - 1;
    endfunction

    function int load_random(int tile, int latency = 0);
      row_data_t rows[ROWS];
      foreach (rows[r]) rows[r] = rand_row();
      return load_image(tile, rows, latency);
    endfunction

    function int issue_cycle(int number);
      return first_issue.exists(number) ? first_issue[number] : -1;
    endfunction

    function int done_cycle(int number);
      return first_done.exists(number) ? first_done[number] : -1;
    endfunction

    function void require_passed(int op, int mem, string what);
      require(issue_cycle(op) >= 0 && done_cycle(mem) >= 0 && issue_cycle(op) < done_cycle(mem),
              $sformatf(
              "%s issued in cycle %0d, not before the done report of the older memory op in %0d",
              what,
              issue_cycle(op),
              done_cycle(mem)
              ));
    endfunction
  endclass

  // STEP 0 WITH ALL-ZERO OPERANDS, GATING OFF AND ON
  // Tiles 0 to 3 hold INT images and tiles 4 to 7 FP8 images, each set as nonzero A,
  // nonzero B, zero first K-slice and all zero.
  class review_gating_test extends review_test;
    localparam int CASES = 5;
    localparam int NONZERO_A = 0;
    localparam int NONZERO_B = 1;
    localparam int FIRST_ZERO = 2;
    localparam int ALL_ZERO = 3;
    localparam int FP_SET = 4;

    int    a_of      [CASES] = '{FIRST_ZERO, NONZERO_A, FIRST_ZERO, ALL_ZERO, NONZERO_A};
    int    b_of      [CASES] = '{NONZERO_B, FIRST_ZERO, FIRST_ZERO, NONZERO_B, ALL_ZERO};
    string case_names[CASES] = '{
        "A first slice zero",
        "B first slice zero",
        "both first slices zero",
        "A zero",
        "B zero"
    };

    function new(mxu_tb_env env);
      super.new(env, "review_gating");
    endfunction

    // Finite and nonzero in E4M3 and in E5M2
    function logic [7:0] fp_nonzero_byte();
      logic [7:0] x;
      do begin
        x = 8'($urandom);
      end while (x[6:3] == 4'h0 || x[6:3] == 4'hF || x[6:2] == 5'h00 || x[6:2] == 5'h1F);
      return x;
    endfunction

    function row_data_t image_row(bit fp, int kind);
      row_data_t row;
      if (kind == ALL_ZERO) return '0;
      if (fp) begin
        for (int n = 0; n < ROW_BYTES; n++) row[8*n+:8] = fp_nonzero_byte();
      end else begin
        row = rand_row() | {ROW_BYTES{8'h11}};
      end
      if (kind == FIRST_ZERO) row[SLICE_W-1:0] = '0;
      return row;
    endfunction

    function int issue_offset(int number, int start);
      return env.issue_of.exists(number) ? env.issue_of[number] - start : -1;
    endfunction

    // Every case runs right behind a nonzero op on C0, so a step 0 that holds instead of
    // loading leaves the C0 sum in C1.
    task gating_pass(bit gate, ref int reads[$], ref int issues[$], ref int reports[$]);
      int mmas[$];
      int start;
      void'(env.push(mk_csrw(CSR_CFG, csr_data_t'(gate))));
      settle();
      env.gate.clear();
      foreach (ALL_FMTS[f]) begin
        fmt_e fmt = ALL_FMTS[f];
        bit   fp = fmt == FMT_E4M3 || fmt == FMT_E5M2;
        int   image_set = fp ? FP_SET : 0;
        void'(env.push(mk_zero(0)));
        for (int n = 0; n < CASES; n++) begin
          int first;
          int second;
          int a = image_set + a_of[n];
          int b = image_set + b_of[n];
          void'(env.push(mk_zero(1)));
          first  = env.push(mk_mma(0, image_set + NONZERO_A, image_set + NONZERO_B, fmt, 1, 0));
          second = env.push(mk_mma(1, a, b, fmt, 0, 1));
          mmas.push_back(first);
          mmas.push_back(second);

          // an INT chain continues with step 0 adding nothing
          if (!fp) mmas.push_back(env.push(mk_mma(1, a, b, fmt, 1, 1)));
          read_all(1, reads);
          reads.push_back(env.push(mk_readc(0, n)));
          settle();
          require(issue_offset(second, 0) - issue_offset(first, 0) == STEPS, $sformatf(
                  "%s %s: the op on C1 issued %0d cycles after the op on C0",
                  fmt.name(),
                  case_names[n],
                  issue_offset(second, 0) - issue_offset(first, 0)
                  ));
          require_known(N_IN_TILES + 1, $sformatf("%s %s", fmt.name(), case_names[n]));
        end
        require_known(N_IN_TILES, fmt.name());
      end
      settle();

      // The A zero and B zero cases leave steps 1 to 15 with nothing to add.
      check_gates($sformatf("gating %0d", gate), gate);
      if (gate) require(env.gate.expected_total > 0, "gating on: no step was due to be gated");

      start = env.issue_of.exists(mmas[0]) ? env.issue_of[mmas[0]] : env.cycle;
      foreach (mmas[n]) issues.push_back(issue_offset(mmas[n], start));
      foreach (reads[n]) issues.push_back(issue_offset(reads[n], start));
      foreach (results_at[cycle]) if (cycle >= start) reports.push_back(cycle - start);
    endtask

    task body();
      int reads_off[$];
      int reads_on[$];
      int issues_off[$];
      int issues_on[$];
      int reports_off[$];
      int reports_on[$];

      start();
      env.gate.enabled = 1'b1;
      for (int image_set = 0; image_set <= FP_SET; image_set += FP_SET) begin
        for (int kind = 0; kind < 4; kind++) begin
          row_data_t rows[ROWS];
          foreach (rows[r]) rows[r] = image_row(image_set == FP_SET, kind);
          void'(load_image(image_set + kind, rows));
        end
      end
      settle();
      for (int t = 0; t < N_IN_TILES; t++) require_known(t, "images");

      gating_pass(1'b0, reads_off, issues_off, reports_off);
      gating_pass(1'b1, reads_on, issues_on, reports_on);
      void'(env.push(mk_csrw(CSR_CFG, '0)));

      // cycle counts equal with gating on and off
      require(reports_off.size() == reads_off.size(), $sformatf(
              "gating off: %0d result cycles for %0d READCs",
              reports_off.size(),
              reads_off.size()
              ));
      require(issues_on.size() == issues_off.size(), "the two passes issued different op counts");
      foreach (issues_off[n]) begin
        require(issues_off[n] >= 0 && issues_on[n] == issues_off[n], $sformatf(
                "op %0d of the pass issued at +%0d with gating off and at +%0d with gating on",
                n,
                issues_off[n],
                issues_on[n]
                ));
      end
      require(reports_on == reports_off, "result cycles differ with gating on");

      // results equal with gating on and off, besides the model comparison
      foreach (reads_off[n]) begin
        row_data_t off;
        row_data_t on;
        bit got_off = result_of(reads_off[n], off);
        bit got_on = result_of(reads_on[n], on);
        require(got_off && got_on && off == on, $sformatf("READC %0d differs with gating on", n));
      end
      $display("gating off and on: %0d issue cycles, %0d result cycles and %0d READC rows compared",
               issues_off.size(), reports_off.size(), reads_off.size());
    endtask
  endclass

  // LOAD ROWS INTO ONE C TILE UNDER READC OF THE OTHERS
  class review_c_port_test extends review_test;
    int readc_at[int];  // cycles with a READC issue
    int rsp_cycles[$];  // responses to the LOAD of a C tile

    function new(mxu_tb_env env);
      super.new(env, "review_c_port");
    endfunction

    // At a tick the LSU model holds the response that it drives in the next cycle.
    task watch_port();
      forever begin
        @(env.tick);
        if (env.s_issued_op != null && env.s_issued_op.u.op == OP_READC) readc_at[env.cycle] = 1;
        if (env.lsu.rsp_valid && !env.lsu.rsp_stale) begin
          mxu_tb_op op = env.sb.tag_op[env.lsu.rsp.tag];
          if (op != null && op.u.op == OP_LOAD && is_c_tile(op.u.tile)) begin
            rsp_cycles.push_back(env.cycle + 1);
          end
        end
      end
    endtask

    task round(int c, int start_row);
      int first_rsp;
      int last_rsp;
      int missing = 0;
      int results_before = env.sb.results;
      row_data_t rows[ROWS];
      addr_t base = next_image();

      rsp_cycles.delete();
      foreach (rows[r]) rows[r] = rand_row();
      for (int r = 0; r < ROWS; r++) env.mem_write(base + addr_t'(r * ROW_BYTES), rows[r]);
      void'(env.push(mk_load(N_IN_TILES + c, base, 64, start_row)));
      for (int n = 0; n < READ_STREAM; n++) begin
        void'(env.push(mk_readc((c + 1 + n % 3) % N_C_TILES, (n * 5) % ROWS)));
      end
      settle();

      // The row writes fall somewhere after their responses, so a READC must issue in every
      // cycle from the first response to a few cycles past the last.
      require(rsp_cycles.size() == ROWS - start_row, $sformatf(
              "C%0d: %0d responses seen, expected %0d", c, rsp_cycles.size(), ROWS - start_row));
      if (rsp_cycles.size() == 0) return;
      first_rsp = rsp_cycles[0];
      last_rsp  = rsp_cycles[0];
      foreach (rsp_cycles[n]) begin
        if (rsp_cycles[n] < first_rsp) first_rsp = rsp_cycles[n];
        if (rsp_cycles[n] > last_rsp) last_rsp = rsp_cycles[n];
      end
      for (int x = first_rsp; x <= last_rsp + 3; x++) if (!readc_at.exists(x)) missing++;
      require(missing == 0, $sformatf(
              "C%0d: no READC issued in %0d of the cycles %0d to %0d around the load rows",
              c,
              missing,
              first_rsp,
              last_rsp + 3
              ));
      require(env.sb.results - results_before == READ_STREAM, $sformatf(
              "C%0d: %0d READC results, expected %0d",
              c,
              env.sb.results - results_before,
              READ_STREAM
              ));
      require_known(N_IN_TILES + c, $sformatf("C%0d after its LOAD", c));
      $display("C%0d from row %0d: load responses in %0d..%0d, %0d READCs beside them", c,
               start_row, first_rsp, last_rsp, READ_STREAM);
    endtask

    task body();
      start();
      fork
        watch_port();
      join_none
      env.cfg.lat_min = 6;
      env.cfg.lat_max = 12;
      for (int c = 0; c < N_C_TILES; c++) void'(load_random(N_IN_TILES + c));
      settle();
      for (int c = 0; c < N_C_TILES; c++) require_known(N_IN_TILES + c, "C images");
      for (int c = 0; c < N_C_TILES; c++) round(c, 0);
      round(2, 8);
      env.cfg.lat_min = 4;
      env.cfg.lat_max = 30;
    endtask
  endclass

  // MMA, READC AND ZERO PASS INCOMPLETE MEMORY OPS
  class review_mem_pass_test extends review_test;
    function new(mxu_tb_env env);
      super.new(env, "review_mem_pass");
    endfunction

    // A STORE whose rows all take the slow latency, returned by program number
    function int slow_store(int tile);
      addr_t base = next_image();
      for (int r = 0; r < ROWS; r++) env.lsu.latency_once[base+addr_t'(r*ROW_BYTES)] = SLOW;
      return env.push(mk_store(tile, base));
    endfunction

    task body();
      int mem;
      int ops[$];
      string names[$];
      int loads[STREAM_LOOPS+1];
      int mmas[STREAM_LOOPS];
      int first;

      start();
      preload_all();
      zero_all_c();
      settle();

      // behind a slow LOAD of an input tile, then its reader
      mem = load_random(0, SLOW);
      ops.push_back(env.push(mk_mma(1, 2, 3, FMT_INT8)));
      names.push_back("MMA on C1 behind a LOAD");
      ops.push_back(env.push(mk_readc(2, 4)));
      names.push_back("READC of C2 behind a LOAD");
      ops.push_back(env.push(mk_zero(3)));
      names.push_back("ZERO of C3 behind a LOAD");
      ops.push_back(env.push(mk_mma(2, 4, 5, FMT_E4M3)));
      names.push_back("MMA on C2 behind a LOAD");
      ops.push_back(env.push(mk_readc(1, 7)));
      names.push_back("READC of C1 behind a LOAD");
      void'(env.push(mk_mma(3, 0, 1, FMT_INT4)));
      settle();
      foreach (ops[n]) require_passed(ops[n], mem, names[n]);
      ops.delete();
      names.delete();

      // behind a slow STORE of an input tile
      mem = slow_store(7);
      ops.push_back(env.push(mk_mma(1, 7, 6, FMT_INT8)));
      names.push_back("MMA reading the STORE source");
      ops.push_back(env.push(mk_zero(0)));
      names.push_back("ZERO of C0 behind a STORE");
      ops.push_back(env.push(mk_readc(3, 2)));
      names.push_back("READC of C3 behind a STORE");
      settle();
      foreach (ops[n]) require_passed(ops[n], mem, names[n]);
      ops.delete();
      names.delete();

      // behind a slow STORE of a C tile
      mem = slow_store(N_IN_TILES + 2);
      ops.push_back(env.push(mk_readc(2, 5)));
      names.push_back("READC of the stored C");
      ops.push_back(env.push(mk_mma(3, 0, 1, FMT_E5M2)));
      names.push_back("MMA on C3 behind a STORE of C2");
      ops.push_back(env.push(mk_zero(0)));
      names.push_back("ZERO of C0 behind a STORE of C2");
      settle();
      foreach (ops[n]) require_passed(ops[n], mem, names[n]);

      // Double-buffered loop at a fixed latency. Each MMA needs the LOAD two places
      // ahead of it and must not wait for the LOAD just ahead of it.
      env.cfg.lat_min = STREAM_LATENCY;
      env.cfg.lat_max = STREAM_LATENCY;
      for (int n = 0; n <= STREAM_LOOPS; n++) begin
        for (int r = 0; r < ROWS; r++) begin
          env.mem_write(STREAM_AREA + addr_t'(n * 1024 + r * ROW_BYTES), rand_row());
        end
      end
      loads[0] = env.push(mk_load(0, STREAM_AREA));
      settle();
      first = env.sb.mma_issues.size();
      for (int n = 0; n < STREAM_LOOPS; n++) begin
        loads[n+1] = env.push(mk_load((n + 1) % 2, STREAM_AREA + addr_t'((n + 1) * 1024)));
        mmas[n] = env.push(mk_mma(n % 4, n % 2, 2, FMT_INT8, 1'($urandom), 1'($urandom)));
      end
      settle();
      for (int n = 0; n < STREAM_LOOPS; n++) begin
        require_passed(mmas[n], loads[n+1], $sformatf("streamed MMA %0d", n));
      end
      figure("streamed array busy", array_busy(first), "%");
      require(env.sb.mma_issues.size() - first == STREAM_LOOPS, "not every streamed MMA issued");
      env.cfg.lat_min = 4;
      env.cfg.lat_max = 30;
    endtask
  endclass

endpackage
