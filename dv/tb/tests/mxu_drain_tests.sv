// Top-level tests of the drain: reuse at full rate, reset in a drain beat and flushes near a chain.
package mxu_tb_drain_tests_pkg;
  import mxu_pkg::*;
  import mxu_ref_pkg::*;
  import mxu_tb_pkg::*;
  import mxu_tb_tests_pkg::*;
  import mxu_tb_fp_tests_pkg::*;
  import mxu_tb_csr_tests_pkg::*;

  localparam addr_t DRAIN_AREA = 64'h7800_0000;  // tile images, 4 KiB apart, 64 KiB a round
  localparam addr_t DRAIN_RESULT_AREA = 64'h7900_0000;
  localparam int DRAW_TRIES = 32;
  localparam int SWEEP_TAIL = 4;  // flush cycles swept past the second issue

  typedef struct {
    int   c;
    int   a;
    int   b;
    fmt_e fmt;
    bit   a_signed;
    bit   b_signed;
  } mma_plan_t;

  function automatic mma_plan_t plan_mma(int c, int a, int b, fmt_e fmt, bit a_signed = 1'b1,
                                         bit b_signed = 1'b1);
    mma_plan_t m;
    m.c        = c;
    m.a        = a;
    m.b        = b;
    m.fmt      = fmt;
    m.a_signed = a_signed;
    m.b_signed = b_signed;
    return m;
  endfunction

  // BACK-TO-BACK DRAINS
  class drain_reuse_test extends mxu_fp_base_test;
    row_data_t images[N_TILES][ROWS];  // tile images of the current round
    row_data_t planned[N_C_TILES][ROWS];  // C tiles after the round, computed from the images
    int readc_rows;
    int stored_rows;

    function new(mxu_tb_env env);
      super.new(env, "drain_reuse");
    endfunction

    function logic [WORD_W-1:0] mma_word(mma_plan_t m, int i, int j, logic [WORD_W-1:0] c_in);
      fflags_t flags;
      if (m.fmt == FMT_E4M3 || m.fmt == FMT_E5M2) begin
        return
            mxu_ref_model::fp_dot(images[m.a][i], images[m.b][j], c_in, m.fmt == FMT_E5M2, flags);
      end
      return c_in + mxu_ref_model::int_dot(
          images[m.a][i], images[m.b][j], m.fmt == FMT_INT4, m.a_signed, m.b_signed
      );
    endfunction

    // Runs the round on the images. Returns the first MMA whose result has two equal
    // words in one column, or a word equal to the one the MMA before left at that
    // place, and -1 when there is none.
    function int first_collision(mma_plan_t plan[$]);
      logic [WORD_W-1:0] last[ROWS][COLS];
      for (int c = 0; c < N_C_TILES; c++) begin
        for (int r = 0; r < ROWS; r++) planned[c][r] = images[N_IN_TILES+c][r];
      end

      foreach (plan[n]) begin
        logic [WORD_W-1:0] result[ROWS][COLS];
        for (int i = 0; i < ROWS; i++) begin
          for (int j = 0; j < COLS; j++) begin
            result[i][j] = mma_word(plan[n], i, j, planned[plan[n].c][i][WORD_W*j+:WORD_W]);
          end
        end

        for (int j = 0; j < COLS; j++) begin
          for (int i = 0; i < ROWS; i++) begin
            for (int k = i + 1; k < ROWS; k++) if (result[i][j] == result[k][j]) return n;
            if (n > 0 && result[i][j] == last[i][j]) return n;
          end
        end

        for (int i = 0; i < ROWS; i++) begin
          for (int j = 0; j < COLS; j++) begin
            planned[plan[n].c][i][WORD_W*j+:WORD_W] = result[i][j];
            last[i][j] = result[i][j];
          end
        end
      end
      return -1;
    endfunction

    function void draw_tile(int tile, bit fp);
      for (int r = 0; r < ROWS; r++) begin
        if (tile >= N_IN_TILES) images[tile][r] = fp ? fp32_row() : rand_row();
        else images[tile][r] = fp ? fp_row(0) : rand_row();
      end
    endfunction

    // Draws every tile so that the rows of each result differ, then loads them
    function void draw_round(int round, mma_plan_t plan[$], bit fp);
      int bad = 0;
      for (int t = 0; t < N_TILES; t++) draw_tile(t, fp);
      for (int tries = 0; tries < DRAW_TRIES && bad >= 0; tries++) begin
        bad = first_collision(plan);
        if (bad >= 0) draw_tile(plan[bad].a, fp);
      end
      if (bad >= 0) begin
        fail($sformatf(
             "round %0d: no operands with distinct result rows in %0d draws", round, DRAW_TRIES));
      end

      for (int t = 0; t < N_TILES; t++) begin
        row_data_t rows[ROWS];
        for (int r = 0; r < ROWS; r++) rows[r] = images[t][r];
        env.load_tile(t, DRAIN_AREA + addr_t'(round) * 64'h1_0000 + addr_t'(t) * 64'h1000, rows);
      end
    endfunction

    task run_round(int round, string what, mma_plan_t plan[$], bit fp, bit store);
      int mmas[$];
      int reads[$];
      int results_before;

      draw_round(round, plan, fp);
      settle();

      results_before = env.sb.results;
      foreach (plan[n]) begin
        mmas.push_back(
            env.push(
            mk_mma(plan[n].c, plan[n].a, plan[n].b, plan[n].fmt, plan[n].a_signed, plan[n].b_signed)
            ));
      end
      for (int c = 0; c < N_C_TILES; c++) begin
        if (store) begin
          void'(env.push(
              mk_store(
                  N_IN_TILES + c,
                  DRAIN_RESULT_AREA + addr_t'(round) * 64'h1000 + addr_t'(c) * 64'h400)
          ));
        end else begin
          read_all(c, reads);
        end
      end
      settle();

      require_gaps(mmas, what);

      // The comparison means something only when the model knows every word.
      for (int c = 0; c < N_C_TILES; c++) begin
        for (int r = 0; r < ROWS; r++) begin
          row_data_t known;
          row_data_t data = env.model.get_row_mask(N_IN_TILES + c, r, known);
          require(known == '1, $sformatf("%s: the model does not know C%0d row %0d", what, c, r));
          require(data == planned[c][r], $sformatf(
                  "%s: the model's C%0d row %0d differs from the planned round", what, c, r));
        end
      end
      if (store) begin
        stored_rows += N_C_TILES * ROWS;
        for (int r = 0; r < N_C_TILES * ROWS; r++) begin
          row_data_t known;
          void'(env.model.mem_read_mask(
              DRAIN_RESULT_AREA + addr_t'(round) * 64'h1000 + addr_t'(r * ROW_BYTES), known
          ));
          require(known == '1, $sformatf("%s: the model does not know stored row %0d", what, r));
        end
      end else begin
        require(env.sb.results - results_before == reads.size(), $sformatf(
                "%s: %0d READC results for %0d READCs",
                what,
                env.sb.results - results_before,
                reads.size()
                ));
        readc_rows += env.sb.results - results_before;
      end
      $display("%s: %0d MMAs 16 cycles apart, C read back by %s", what, mmas.size(),
               store ? "STORE" : "READC");
    endtask

    task body();
      mma_plan_t plan[$];
      watch_results();

      // one format, every C tile, then C0 again
      foreach (ALL_FMTS[f]) begin
        fmt_e fmt = ALL_FMTS[f];
        bit   fp = fmt == FMT_E4M3 || fmt == FMT_E5M2;
        plan = '{
            plan_mma(0, 0, 1, fmt, 1, 1),
            plan_mma(1, 2, 3, fmt, 1, 0),
            plan_mma(2, 4, 5, fmt, 0, 1),
            plan_mma(3, 6, 7, fmt, 0, 0),
            plan_mma(0, 1, 0, fmt, 1, 1)
        };
        run_round(f, fmt.name(), plan, fp, f % 2 == 1);
      end

      // INT chains, each ending in a drain that another drain follows 16 cycles later
      plan = '{
          plan_mma(0, 0, 1, FMT_INT8, 1, 1),
          plan_mma(0, 2, 3, FMT_INT8, 0, 1),
          plan_mma(1, 4, 5, FMT_INT4, 1, 1),
          plan_mma(1, 6, 7, FMT_INT4, 1, 0),
          plan_mma(1, 1, 2, FMT_INT8, 1, 1),
          plan_mma(2, 3, 4, FMT_INT8, 0, 0),
          plan_mma(3, 5, 6, FMT_INT4, 0, 1),
          plan_mma(3, 7, 0, FMT_INT4, 1, 1)
      };
      run_round(4, "INT chains", plan, 1'b0, 1'b0);

      // A format change between consecutive drains. An INT op never precedes an FP op
      // on one C, so that no FP op reads an INT sum as a NaN.
      plan = '{
          plan_mma(0, 0, 1, FMT_E4M3),
          plan_mma(1, 2, 3, FMT_INT8, 1, 1),
          plan_mma(2, 4, 5, FMT_E5M2),
          plan_mma(3, 6, 7, FMT_INT4, 1, 0),
          plan_mma(0, 1, 2, FMT_INT8, 0, 1),
          plan_mma(2, 3, 0, FMT_E4M3),
          plan_mma(3, 5, 4, FMT_INT8, 1, 1)
      };
      run_round(5, "mixed formats", plan, 1'b1, 1'b1);

      env.sb.compare_memory();
      require_compared(stored_rows);
      $display("compares: %0d READC rows, %0d stored C rows, %0d memory rows", readc_rows,
               stored_rows, env.sb.compared_rows);
    endtask
  endclass

  // RESET IN A DRAIN BEAT
  class reset_beat_test extends mxu_csr_base_test;
    int beat;
    int reset_start = -1;  // first cycle of the last reset
    int mem_idle_after_reset = -1;  // first cycle out of reset with i_mem_idle high
    int request_after_reset = -1;  // first LSU request out of reset
    bit last_rst_n = 1'b1;

    function new(mxu_tb_env env, string name, int beat);
      super.new(env, name);
      this.beat = beat;
    endfunction

    // At a tick the env holds the inputs it drives in the next cycle.
    task monitor();
      forever begin
        @(env.tick);
        if (!env.rst_n && last_rst_n) begin
          reset_start          = env.cycle + 1;
          mem_idle_after_reset = -1;
          request_after_reset  = -1;
        end
        last_rst_n = env.rst_n;
        if (env.rst_n && env.lsu.idle && mem_idle_after_reset < 0) begin
          mem_idle_after_reset = env.cycle + 1;
        end
        if (env.s_req_valid && request_after_reset < 0 && env.cycle > reset_start) begin
          request_after_reset = env.cycle;
        end
      end
    endtask

    function void load_image(int tile, addr_t base);
      row_data_t rows[ROWS];
      foreach (rows[r]) rows[r] = rand_row();
      env.load_tile(tile, base, rows);
    endfunction

    task body();
      int pre_reset[$];
      int post_reset[$];
      int length = (beat == 0) ? 4 : 6;
      int mma;
      int mma_cycle;
      int first;
      int first_issue;
      int results_before;
      int reads[$];
      int traps;

      watch_results();
      fork
        monitor();
      join_none

      // Registers away from their reset values, with one trap behind them
      preload_all();
      zero_all_c();
      settle();
      env.lsu.add_fault(DRAIN_AREA + 6 * ROW_BYTES, 4'd9);
      load_image(4, DRAIN_AREA);
      set_before_reset(6, pre_reset);
      expect_csr(pre_reset[4], 32'h0009_2400, 32'hFFFF_FF00, "FAULT_INFO before reset");
      traps = env.trap_cycles.size();

      // A LOAD whose responses wait until after reset, one of them faulted, two MMAs,
      // and a STORE and a READC queued behind the LOAD
      // Short latencies, so that every old response is due when reset ends
      env.cfg.lat_min = 4;
      env.cfg.lat_max = 8;
      env.lsu.hold_until = env.cycle + 100000;
      env.lsu.add_fault(DRAIN_AREA + 64'h1000 + 2 * ROW_BYTES, 4'd11);
      load_image(5, DRAIN_AREA + 64'h1000);
      mma = env.push(mk_mma(1, 0, 1, FMT_INT8, 1, 1));
      void'(env.push(mk_mma(2, 2, 3, FMT_INT4, 0, 1)));
      void'(env.push(mk_store(11, DRAIN_RESULT_AREA)));
      void'(env.push(mk_readc(1, 0)));
      env.wait_issue(mma, mma_cycle);
      if (env.cycle > mma_cycle + DRAIN_BEAT0 + beat - 2) begin
        fail("the MMA issue was seen too late to place the reset");
        return;
      end
      while (env.cycle < mma_cycle + DRAIN_BEAT0 + beat - 2) env.wait_cycles(1);
      require(env.lsu.open_q.size() > 0, "no LSU request outstanding at reset");
      env.core.hold = 1'b1;
      env.reset_left = length;
      env.lsu.hold_until = mma_cycle + DRAIN_BEAT0 + beat + length;
      while (env.rst_n || env.reset_end_cycle >= 0) env.wait_cycles(1);
      require(reset_start == mma_cycle + DRAIN_BEAT0 + beat, $sformatf(
              "reset began at t+%0d of the MMA, planned t+%0d",
              reset_start - mma_cycle,
              DRAIN_BEAT0 + beat
              ));
      $display("MMA issued in %0d, reset in %0d..%0d (t+%0d, %0d cycles)", mma_cycle, reset_start,
               reset_start + length - 1, reset_start - mma_cycle, length);

      // Program after reset, offered from the first cycle after reset. Tiles are
      // undefined after reset, so every tile read below is written first.
      load_image(0, DRAIN_AREA + 64'h2000);
      first = env.core.numbers - 1;
      load_image(1, DRAIN_AREA + 64'h3000);
      read_all_csrs(post_reset);
      void'(env.push(mk_zero(1)));
      load_image(10, DRAIN_AREA + 64'h4000);
      void'(env.push(mk_mma(1, 0, 1, FMT_INT8, 1, 1)));
      void'(env.push(mk_mma(1, 1, 0, FMT_INT8, 0, 1)));
      void'(env.push(mk_mma(2, 0, 0, FMT_INT4, 1, 0)));
      read_all(1, reads);
      void'(env.push(mk_store(10, DRAIN_RESULT_AREA + 64'h1000)));
      void'(env.push(mk_csrr(CSR_FFLAGS)));

      while (env.cycle < reset_start + length - 2) env.wait_cycles(1);
      env.core.hold = 1'b0;
      env.wait_cycles(1);
      require(env.reset_end_cycle == reset_start + length, "reset did not end as planned");
      require(env.core.valid && env.core.offer.number == first,
              "the first op is not offered in the first cycle after reset");
      require(env.lsu.rsp_valid && env.lsu.rsp_stale,
              "no response of an old request in the first cycle after reset");
      require(!env.lsu.idle, "i_mem_idle high in the first cycle after reset");
      env.wait_cycles(1);
      require(env.s_idle, "o_idle low in the first cycle after reset, with the queue empty");

      results_before = env.sb.results;
      env.wait_issue(first, first_issue);
      settle();

      require(env.accept_of.exists(first) && env.accept_of[first] == env.reset_end_cycle,
              "the first op after reset was not taken in the first cycle after it");
      $display("after reset: accept %0d, issue %0d, i_mem_idle %0d, first request %0d",
               env.accept_of[first] - env.reset_end_cycle, first_issue - env.reset_end_cycle,
               mem_idle_after_reset - env.reset_end_cycle,
               request_after_reset - env.reset_end_cycle);
      require(mem_idle_after_reset > env.reset_end_cycle,
              "i_mem_idle did not stay low after reset while old responses arrived");
      require(request_after_reset >= mem_idle_after_reset,
              "LSU request before i_mem_idle was seen after reset");
      require(env.trap_cycles.size() == traps, "a trap after reset, from a dropped response");
      expect_reset_values(post_reset, $sformatf("after reset in drain beat %0d", beat));
      for (int r = 0; r < ROWS; r++) begin
        row_data_t known;
        void'(env.model.get_row_mask(N_IN_TILES + 1, r, known));
        require(known == '1, $sformatf("the model does not know C1 row %0d after reset", r));
        void'(env.model.get_row_mask(N_IN_TILES + 2, r, known));
        require(known == '1, $sformatf("the model does not know C2 row %0d after reset", r));
      end
      env.sb.compare_memory();
      $display("compares: %0d results (READC and CSRR), %0d memory rows",
               env.sb.results - results_before, env.sb.compared_rows);
      require(env.sb.results - results_before == post_reset.size() + reads.size() + 1, $sformatf(
              "%0d results after reset, expected %0d",
              env.sb.results - results_before,
              post_reset.size() + reads.size() + 1
              ));
    endtask
  endclass

  // FLUSH SWEEP OVER A PAIR OF MMAS ON ONE C
  class flush_chain_test extends mxu_fp_base_test;
    fmt_e fmt;
    row_data_t c_image[ROWS];
    int offered_at[int];  // first cycle each program number was offered
    int issue_count[int];
    int issue_cycles[int];  // cycles with an issue
    int readc_rows;
    int selection_hits;  // flushes in the cycle that selects the second op

    function new(mxu_tb_env env, string name, fmt_e fmt);
      super.new(env, name);
      this.fmt = fmt;
    endfunction

    task monitor();
      forever begin
        @(env.tick);
        if (env.core.offer != null && !offered_at.exists(env.core.offer.number)) begin
          offered_at[env.core.offer.number] = env.cycle + 1;
        end
        if (env.s_issued_op != null) begin
          if (!issue_count.exists(env.s_issued_op.number)) issue_count[env.s_issued_op.number] = 0;
          issue_count[env.s_issued_op.number]++;
          issue_cycles[env.cycle] = 1;
        end
      end
    endtask

    function bit fp();
      return fmt == FMT_E4M3 || fmt == FMT_E5M2;
    endfunction

    // One pair with a flush offset cycles after the first offer, or none when negative.
    // Returns the first offer and the issues of both MMAs.
    task point(int offset, output int offer, output int first_issue, output int second_issue);
      int ops[4];
      int reads[$];
      int pushed;
      int flush_cycle;
      int results_before;
      string what = (offset < 0) ? "no flush" : $sformatf("flush at offer+%0d", offset);

      env.load_tile(N_IN_TILES, DRAIN_AREA + 64'h8000, c_image);
      settle();

      // The core offers an op pushed now two cycles later.
      results_before = env.sb.results;
      pushed = env.cycle;
      ops[0] = env.push(mk_mma(0, 0, 1, fmt, 1, 1));
      ops[1] = env.push(mk_mma(0, 2, 3, fmt, 1, 0));
      ops[2] = env.push(mk_readc(0, 0));
      ops[3] = env.push(mk_readc(0, ROWS - 1));
      flush_cycle = pushed + 2 + offset;
      if (offset >= 0) env.core.flush_at = flush_cycle;
      settle();
      read_all(0, reads);
      settle();

      offer = offered_at.exists(ops[0]) ? offered_at[ops[0]] : -1;
      first_issue = env.issue_of.exists(ops[0]) ? env.issue_of[ops[0]] : -1;
      second_issue = env.issue_of.exists(ops[1]) ? env.issue_of[ops[1]] : -1;
      require(offer == pushed + 2, $sformatf(
              "%s: first MMA offered in cycle %0d, planned %0d", what, offer, pushed + 2));
      foreach (ops[n]) begin
        int count = issue_count.exists(ops[n]) ? issue_count[ops[n]] : 0;
        require(count == 1, $sformatf(
                "%s: op %0d of the pair reported issued %0d times", what, n, count));
      end
      if (offset >= 0) begin
        require(env.flush_cycles.size() > 0 && env.flush_cycles[$] == flush_cycle, $sformatf(
                "%s: no flush in cycle %0d", what, flush_cycle));
        require(!issue_cycles.exists(flush_cycle + 1), $sformatf(
                "%s: an op issued in the cycle after the flush", what));
      end
      for (int r = 0; r < ROWS; r++) begin
        row_data_t known;
        void'(env.model.get_row_mask(N_IN_TILES, r, known));
        require(known == '1, $sformatf("%s: the model does not know C0 row %0d", what, r));
      end
      require(env.sb.results - results_before == ROWS + 2, $sformatf(
              "%s: %0d READC results, expected %0d", what, env.sb.results - results_before, ROWS + 2
              ));
      readc_rows += env.sb.results - results_before;
      $display("%s: offer %0d, MMA issues t+%0d and t+%0d, flush %0d", what, offer,
               first_issue - offer, second_issue - offer, offset < 0 ? -1 : flush_cycle - offer);
    endtask

    task body();
      int offer;
      int first_issue;
      int second_issue;
      int last_offset;
      int selection;

      watch_results();
      fork
        monitor();
      join_none
      for (int t = 0; t < 4; t++) begin
        row_data_t rows[ROWS];
        foreach (rows[r]) rows[r] = fp() ? fp_row(0) : rand_row();
        env.load_tile(t, DRAIN_AREA + addr_t'(t) * 64'h1000, rows);
      end
      foreach (c_image[r]) c_image[r] = fp() ? fp32_row() : rand_row();
      settle();

      point(-1, offer, first_issue, second_issue);
      require(second_issue - first_issue == STEPS, $sformatf(
              "without a flush the second MMA issued %0d cycles after the first",
              second_issue - first_issue
              ));
      last_offset = second_issue - offer + SWEEP_TAIL;
      selection   = second_issue - 1 - offer;

      for (int offset = 0; offset <= last_offset; offset++) begin
        int f_offer;
        int f_first;
        int f_second;
        point(offset, f_offer, f_first, f_second);
        if (offset == selection) begin
          selection_hits++;
          require(f_second > second_issue - offer + f_offer, $sformatf(
                  "the second MMA issued at offer+%0d after a flush in its selection cycle",
                  f_second - f_offer
                  ));
        end
      end
      require(selection_hits == 1, "no flush in the cycle that selects the second MMA");
      $display("compares: %0d READC rows over %0d runs", readc_rows, last_offset + 2);
    endtask
  endclass

endpackage
