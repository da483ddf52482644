// Top-level tests of reset at every point of a mixed program and in the middle of an MMA.
package mxu_tb_reset_tests_pkg;
  import mxu_pkg::*;
  import mxu_ref_pkg::*;
  import mxu_tb_pkg::*;
  import mxu_tb_tests_pkg::*;
  import mxu_tb_fp_tests_pkg::*;
  import mxu_tb_csr_tests_pkg::*;

  localparam addr_t RESET_AREA = 64'h7A00_0000;  // tile images, 4 KiB apart
  localparam addr_t RESET_FAULT_AREA = 64'h7A10_0000;  // source of the faulting LOAD
  localparam addr_t RESET_RESULT_AREA = 64'h7B00_0000;
  localparam addr_t MEM_SOURCE_AREA = 64'h7C00_0000;  // traffic cut by reset, 4 KiB slots
  localparam addr_t MEM_SINK_AREA = 64'h7C10_0000;
  localparam addr_t MEM_FRESH_AREA = 64'h7C20_0000;  // reloads after the reset
  localparam addr_t MEM_CHECK_AREA = 64'h7C30_0000;
  localparam int FAULT_ROW = 5;
  localparam int SLOW_ROW = 9;
  localparam int SLOW_LATENCY = 20;
  localparam int FIRST_KINDS = 4;
  localparam int AIM_LIMIT = 5000;  // cycles to wait for the event that a cut is aimed at
  localparam int STORE_AIM_MIN = 2;  // cut offsets from the first STORE request
  localparam int STORE_AIM_MAX = 16;
  // The coverage enum of FP32 classes also has a member FP32_SNAN (value 5), and Verilator
  // takes that one for the bare name without a warning, so the word is named by its package.
  localparam logic [31:0] SNAN_WORD = mxu_tb_csr_tests_pkg::FP32_SNAN;

  // Point that the cut of a reset_mem round is counted from
  typedef enum int {
    AIM_OFFER,  // the first offer of the traffic
    AIM_STORE,  // the first STORE request
    AIM_FAULT  // the faulted response
  } aim_e;

  // Op offered in the first cycle after reset
  typedef enum int {
    FIRST_CSRR,
    FIRST_CSRW,
    FIRST_LOAD,
    FIRST_ZERO
  } first_e;

  // SHARED RESET SERVICES
  // The reset edges, and the program that follows a reset: one op of the given kind in the
  // first cycle out of reset, every register read, and the LOADs of tiles 0, 1, C0 and C2.
  virtual class mxu_reset_base_test extends mxu_csr_base_test;
    // set by the monitor
    int reset_start = -1;  // first cycle of the last reset
    int first_after = -1;  // first cycle after the last reset
    bit last_rst_n = 1'b1;
    int zero_c = 1;  // C tile of a ZERO offered first

    function new(mxu_tb_env env, string name);
      super.new(env, name);
    endfunction

    // MONITOR
    // At a tick the env holds the inputs it drives in the next cycle, and last_rst_n
    // holds the reset of the cycle that just ended.
    virtual function void watch_cycle();
    endfunction

    virtual function void before_reset();
    endfunction

    virtual function void in_reset();
    endfunction

    virtual function void after_reset();
    endfunction

    task monitor();
      forever begin
        @(env.tick);
        watch_cycle();
        if (!env.rst_n && last_rst_n) begin
          reset_start = env.cycle + 1;
          before_reset();
        end
        if (!env.rst_n) in_reset();
        if (env.rst_n && !last_rst_n) begin
          first_after = env.cycle + 1;
          after_reset();
        end
        last_rst_n = env.rst_n;
      end
    endtask

    // TILE IMAGES
    pure virtual function void image(ref row_data_t rows[ROWS], input int tile);

    // Writes the images of tiles 0, 1, C0 and C2 and returns their LOADs
    function void images(ref uop_t loads[$]);
      int tiles[4] = '{0, 1, 8, 10};
      foreach (tiles[n]) begin
        row_data_t rows[ROWS];
        addr_t base = RESET_AREA + addr_t'(tiles[n]) * 64'h1000;
        image(rows, tiles[n]);
        for (int r = 0; r < ROWS; r++) env.mem_write(base + addr_t'(r * ROW_BYTES), rows[r]);
        loads.push_back(mk_load(tiles[n], base));
      end
    endfunction

    // PROGRAM AFTER A RESET
    // Queued to follow the next reset. Returns the number of its first op.
    function int push_after(first_e kind, ref int csrs[$]);
      int first;
      uop_t loads[$];
      images(loads);
      case (kind)
        FIRST_CSRR: first = env.push_after_reset(mk_csrr(CSR_FFLAGS));
        FIRST_CSRW: begin
          first = env.push_after_reset(mk_csrw(CSR_CFG, 32'h1));
          csrs.push_back(env.push_after_reset(mk_csrr(CSR_CFG)));
        end
        FIRST_LOAD: first = env.push_after_reset(loads.pop_front());
        FIRST_ZERO: begin
          first = env.push_after_reset(mk_zero(zero_c));
          void'(env.push_after_reset(mk_store(N_IN_TILES + zero_c, RESET_RESULT_AREA + 64'h2000)));
          void'(env.push_after_reset(mk_readc(zero_c, 15)));
        end
      endcase
      foreach (CSR_ADDRS[n]) csrs.push_back(env.push_after_reset(mk_csrr(CSR_ADDRS[n])));
      foreach (loads[n]) void'(env.push_after_reset(loads[n]));
      return first;
    endfunction

    // Checks the registers read after the reset
    function void expect_after(first_e kind, int first, int csrs[$], string what);
      if (kind == FIRST_CSRR) expect_csr(first, '0, '1, {what, ", FFLAGS read first"});
      if (kind == FIRST_CSRW) begin
        expect_csr(csrs[0], 32'h1, '1, {what, ", CFG written first"});
        csrs.pop_front();
      end
      foreach (CSR_ADDRS[n]) begin
        string label = $sformatf("%s, CSR 0x%03h", what, CSR_ADDRS[n]);
        case (CSR_ADDRS[n])
          CSR_ID: expect_csr(csrs[n], ID_FULL_SIZE, '1, label);
          CSR_CFG: expect_csr(csrs[n], (kind == FIRST_CSRW) ? 32'h1 : 32'h0, '1, label);
          CSR_STATUS: expect_csr(csrs[n], status_value(csrs[n]), '1, label);
          default: expect_csr(csrs[n], '0, '1, label);
        endcase
      end
    endfunction
  endclass

  // RESET AT EVERY CYCLE OF ONE PROGRAM
  // A fixed program runs from an idle unit and is cut by a reset k cycles after its first
  // offer, for every k up to its length. The program after each reset starts with one op in
  // the first cycle out of reset and reloads the tiles of the next round.
  class reset_sweep_test extends mxu_reset_base_test;
    int lengths[$];  // reset lengths, used in turn
    int tally[string];
    string required[$];  // tallies that must be hit
    int rounds;
    int mma_issue = -1;  // issue cycle of the program's FP MMA
    int mma_number = -1;

    function new(mxu_tb_env env, string name, int reset_lengths[$]);
      super.new(env, name);
      lengths = reset_lengths;
      required = '{
          "request held across the reset edge",
          "request taken in the last cycle",
          "result due in the first reset cycle",
          "CSRW issued in the last cycle",
          "fault freeze, trap pending",
          "trap pulsed, no flush yet",
          "STORE half sent",
          "FP MMA in the array",
          "FP MMA in its drain and rounding",
          "ready high in a reset cycle",
          "response in a reset cycle",
          "flush in a reset cycle",
          "flush in the last reset cycle",
          "old response in the first cycle after",
          "i_mem_idle high in the first cycle after",
          "i_mem_idle low in the first cycle after",
          "first op FIRST_CSRR",
          "first op FIRST_CSRW",
          "first op FIRST_LOAD",
          "first op FIRST_ZERO"
      };
      foreach (lengths[n]) begin
        if (lengths[n] >= 2) begin
          required.push_back("flush in the first cycle after");
          break;
        end
      end
    endfunction

    function void count(string what);
      if (!tally.exists(what)) tally[what] = 0;
      tally[what]++;
    endfunction

    function void watch_cycle();
      if (env.s_issued_op != null && env.s_issued_op.number == mma_number) begin
        mma_issue = env.cycle;
      end
      // o_idle in reset, which the interface leaves open
      if (!last_rst_n) begin
        count(env.s_idle ? "o_idle high in a reset cycle" : "o_idle low in a reset cycle");
      end
    endfunction

    function void before_reset();
      if (env.s_req_valid && env.req_waiting) count("request held across the reset edge");
      if (env.s_req_valid && !env.req_waiting) count("request taken in the last cycle");
      if (env.s_issued_op != null && env.s_issued_op.has_result()) begin
        count("result due in the first reset cycle");
      end
      if (env.s_issued_op != null && env.s_issued_op.u.op == OP_CSRW) begin
        count("CSRW issued in the last cycle");
      end
      if (env.s_done_valid) count("done report in the last cycle");
      if (env.sb.freeze_cycle >= 0 && !env.sb.trap_open) count("fault freeze, trap pending");
      if (env.sb.trap_open) count("trap pulsed, no flush yet");
      if (env.lsu.open_q.size() > 0) count("responses outstanding");
      foreach (env.sb.mem_q[n]) begin
        if (env.sb.mem_q[n].u.op == OP_STORE && env.sb.mem_q[n].next_row > 0 &&
            env.sb.mem_q[n].next_row < ROWS) begin
          count("STORE half sent");
        end
      end
      if (mma_issue >= 0) begin
        int offset = reset_start - mma_issue;
        if (offset < STEPS) count("FP MMA reading its operands");
        else if (offset < DRAIN_BEAT0) count("FP MMA in the array");
        else if (offset < MMA_TO_C_READABLE) count("FP MMA in its drain and rounding");
      end
    endfunction

    function void in_reset();
      if (env.lsu.ready) count("ready high in a reset cycle");
      if (env.lsu.rsp_valid) count("response in a reset cycle");
      if (env.lsu.rsp_valid && env.lsu.rsp.fault) count("faulted response in a reset cycle");
      if (env.core.valid) count("op offered in a reset cycle");
      if (env.core.flush) count("flush in a reset cycle");
      if (env.core.flush && env.reset_left == 0) count("flush in the last reset cycle");
    endfunction

    function void after_reset();
      if (env.lsu.rsp_valid) count("old response in the first cycle after");
      if (env.lsu.idle) count("i_mem_idle high in the first cycle after");
      else count("i_mem_idle low in the first cycle after");
      if (env.core.flush) count("flush in the first cycle after");
    endfunction

    // TILE IMAGES
    function row_data_t lane0_row(logic [7:0] value);
      return row_data_t'(value);
    endfunction

    // C2 holds 2^24 and signalling NaNs, so the FP MMA sets inexact and invalid.
    function row_data_t flag_row(int r);
      row_data_t d;
      for (int j = 0; j < WORDS; j++) d[WORD_W*j+:WORD_W] = ((r + j) % 4 == 0) ? SNAN_WORD : FP32_2P24;
      return d;
    endfunction

    function void image(ref row_data_t rows[ROWS], input int tile);
      foreach (rows[r]) begin
        case (tile)
          0, 1: rows[r] = lane0_row(E4M3_ONE);
          10: rows[r] = flag_row(r);
          default: rows[r] = rand_row();
        endcase
      end
    endfunction

    // THE PROGRAM
    function void push_program();
      env.lsu.add_fault(RESET_FAULT_AREA + FAULT_ROW * ROW_BYTES, 4'd7);
      env.lsu.latency_once[RESET_FAULT_AREA+SLOW_ROW*ROW_BYTES] = SLOW_LATENCY;
      void'(env.push(mk_csrw(CSR_CFG, 32'h1)));
      void'(env.push(mk_csrr(CSR_CFG)));
      mma_number = env.push(mk_mma(2, 0, 1, FMT_E4M3));
      void'(env.push(mk_readc(0, 3)));
      void'(env.push(mk_store(0, RESET_RESULT_AREA)));
      void'(env.push(mk_load(2, RESET_FAULT_AREA)));
      void'(env.push(mk_csrr(CSR_FFLAGS)));
      void'(env.push(mk_readc(2, 7)));
    endfunction

    // ONE ROUND
    task round(int k, int length, output int span);
      int after;
      int csrs[$];
      int start;
      int stop;
      int traps;
      int accept_at;
      bit hold_responses = (k % 2 == 0);
      bit flush_in_reset = (k % 5 == 0);
      bit flush_first = (k % 7 == 3) && length >= 2;
      first_e kind = (k < 0) ? FIRST_CSRR : first_e'(k % FIRST_KINDS);
      string what = $sformatf("reset at offset %0d for %0d cycles", k, length);

      // The unit is idle and holds the images of this round.
      env.cfg.req_ready_pct = 60;
      env.core.hold = 1'b1;
      mma_issue = -1;
      push_program();
      env.wait_cycles(1);
      env.core.hold = 1'b0;
      start = env.cycle + 2;

      // without a reset, measures the program
      if (k < 0) begin
        env.wait_quiet();
        span = env.cycle - start;
        return;
      end

      for (int c = start + k - 2; c <= start + k + length; c++) begin
        while (env.cycle < c) env.wait_cycles(1);
        if (c == start + k - 2) begin
          after = push_after(kind, csrs);
          env.reset_left = length;
          if (hold_responses) env.lsu.hold_until = start + k + length - 1;
          if (flush_in_reset) env.cfg.flush_per_mille = 1000;
        end
        if (c == start + k + length - 2) env.cfg.flush_per_mille = 0;
        if (c == start + k && flush_first) env.core.flush_at = start + k + length;
      end
      require(reset_start == start + k, $sformatf(
              "%s: reset began %0d cycles after the first offer", what, reset_start - start));
      require(env.reset_end_cycle == start + k + length, $sformatf("%s: reset did not end as planned", what));
      require(first_after == env.reset_end_cycle, $sformatf("%s: first cycle after reset not seen", what));
      traps = env.trap_cycles.size();
      env.cfg.req_ready_pct = 100;
      env.wait_quiet();
      stop = env.cycle;

      // The first op is taken in the first cycle after reset, unless a flush met it there.
      accept_at = env.accept_of.exists(after) ? env.accept_of[after] : -1;
      require(accept_at == env.reset_end_cycle + int'(flush_first), $sformatf(
              "%s: first op after reset taken %0d cycles after reset ended, expected %0d",
              what,
              accept_at - env.reset_end_cycle,
              int'(flush_first)
              ));
      require(env.trap_cycles.size() == traps, $sformatf("%s: trap after reset", what));
      expect_after(kind, after, csrs, what);
      count($sformatf("first op %s", kind.name()));
      if (env.trace) $display("%0d %s done, %0d cycles", env.cycle, what, stop - start);
      rounds++;
    endtask

    task body();
      int span;
      uop_t loads[$];
      watch_results();
      fork
        monitor();
      join_none
      env.ready_in_reset        = 1'b1;
      env.cfg.lat_min           = 4;
      env.cfg.lat_max           = 12;
      env.cfg.ready_burst_max   = 4;
      env.cfg.gap_pct           = 0;

      for (int r = 0; r < ROWS; r++) begin
        env.mem_write(RESET_FAULT_AREA + addr_t'(r * ROW_BYTES), rand_row());
      end
      images(loads);
      foreach (loads[n]) void'(env.push(loads[n]));
      settle();
      round(-1, 0, span);
      $display("program runs %0d cycles without a reset", span);
      require(env.trap_cycles.size() == 1, "the program did not trap once without a reset");

      // C2 and the flags changed, so the images are loaded again
      loads.delete();
      images(loads);
      foreach (loads[n]) void'(env.push(loads[n]));
      settle();

      for (int k = 1; k <= span + 4; k++) begin
        int unused;
        round(k, lengths[k%lengths.size()], unused);
      end
      settle();

      foreach (tally[what]) $display("tally %-40s %0d", what, tally[what]);
      foreach (required[n]) begin
        require(tally.exists(required[n]), $sformatf("no round with %s", required[n]));
      end
      $display("%0d rounds, program of %0d cycles", rounds, span);
    endtask
  endclass

  // RESET DURING AN MMA
  // An MMA on C0, with a second MMA on C0 and a READC queued behind it, is cut by a reset
  // that starts offset cycles after its issue. The program after the reset loads new images
  // into the same tiles and runs the same MMA again.
  class reset_mma_test extends mxu_reset_base_test;
    int offset;  // first reset cycle, counted from the MMA issue
    fmt_e fmt;
    first_e kind;
    int length = 2;
    bit poison;  // C images carry a signalling NaN in word 0 of every row

    function new(mxu_tb_env env, string name, int offset, fmt_e fmt, first_e kind);
      super.new(env, name);
      this.offset = offset;
      this.fmt    = fmt;
      this.kind   = kind;
    endfunction

    function bit fp();
      return fmt == FMT_E4M3 || fmt == FMT_E5M2;
    endfunction

    function void image(ref row_data_t rows[ROWS], input int tile);
      foreach (rows[r]) begin
        if (tile < N_IN_TILES) begin
          rows[r] = fp() ? fp_row(0) : rand_row();
        end else begin
          rows[r] = fp() ? fp32_row() : rand_row();
          if (fp() && poison) rows[r][WORD_W-1:0] = SNAN_WORD;
        end
      end
    endfunction

    task body();
      watch_results();
      fork
        monitor();
      join_none
      cut_round();
    endtask

    // ONE CUT MMA
    task cut_round();
      uop_t loads[$];
      int csrs[$];
      int reads[$];
      int cut[$];
      int zero;
      int zero_issue;
      int queue_latency;
      int pushed;
      int planned;
      int mma;
      int mma_issue;
      int first;
      int again;
      int fflags;
      int traps;
      addr_t stored = RESET_RESULT_AREA + 64'h4000;
      string what = $sformatf(
          "reset at t+%0d of the %s MMA for %0d cycles", offset, fmt.name(), length);

      // CFG and FFLAGS away from their reset values. In FP the cut MMA would set invalid.
      poison = 1'b1;
      images(loads);
      foreach (loads[n]) void'(env.push(loads[n]));
      void'(env.push(mk_csrw(CSR_CFG, 32'h1)));
      void'(env.push(mk_csrw(CSR_FFLAGS, 32'h7)));
      settle();
      poison = 1'b0;

      // The reset must be set two cycles ahead, before the issue is seen, so it is placed
      // from the accept to issue latency of an op on the idle unit.
      zero = env.push(mk_zero(3));
      env.wait_issue(zero, zero_issue);
      queue_latency = zero_issue - env.accept_of[zero];
      settle();

      // The core offers an op pushed now two cycles later.
      pushed = env.cycle;
      planned = pushed + 2 + queue_latency + offset;
      mma = env.push(mk_mma(0, 0, 1, fmt, 1, 0));
      cut.push_back(env.push(mk_mma(0, 1, 0, fmt, 0, 1)));
      cut.push_back(env.push(mk_readc(0, 15)));

      // Program after the reset. Tiles are undefined after reset, so every tile that it
      // reads is loaded first.
      first = push_after(kind, csrs);
      again = env.push_after_reset(mk_mma(0, 0, 1, fmt, 1, 0));
      for (int r = 0; r < ROWS; r++) reads.push_back(env.push_after_reset(mk_readc(0, r)));
      void'(env.push_after_reset(mk_store(8, stored)));
      fflags = env.push_after_reset(mk_csrr(CSR_FFLAGS));
      traps = env.trap_cycles.size();

      while (env.cycle < planned - 2) env.wait_cycles(1);
      env.reset_left = length;
      while (env.cycle < planned + length - 1) env.wait_cycles(1);
      require(env.core.valid && env.core.offer != null && env.core.offer.number == first,
              $sformatf("%s: the first op is not offered in the first cycle after reset", what));
      settle();

      mma_issue = env.issue_of.exists(mma) ? env.issue_of[mma] : -1;
      $display("%s: MMA issue %0d, reset %0d..%0d, first op taken %0d cycles after reset",
               what, mma_issue, reset_start, first_after - 1,
               env.accept_of.exists(first) ? env.accept_of[first] - first_after : -1);

      // A reset in the issue cycle cuts the MMA before its issue report.
      if (offset == 0) begin
        require(mma_issue < 0 && reset_start == planned, $sformatf(
                "%s: the MMA issued or the reset began off its issue cycle", what));
      end else begin
        require(mma_issue >= 0 && reset_start == mma_issue + offset, $sformatf(
                "%s: reset began at t+%0d", what, reset_start - mma_issue));
      end
      require(first_after == planned + length && env.reset_end_cycle == first_after, $sformatf(
              "%s: reset did not end as planned", what));

      // The chained MMA issues at t+16 when the reset starts after that cycle.
      foreach (cut[n]) begin
        if (n == 0 && offset > STEPS) begin
          require(env.issue_of.exists(cut[n]) && env.issue_of[cut[n]] == mma_issue + STEPS,
                  $sformatf("%s: the chained MMA did not issue at t+%0d", what, STEPS));
        end else begin
          require(!env.issue_of.exists(cut[n]), $sformatf("%s: a cut op issued", what));
        end
      end
      require(env.accept_of.exists(first) && env.accept_of[first] == first_after, $sformatf(
              "%s: the first op after reset was not taken in the first cycle after it", what));
      require(env.trap_cycles.size() == traps, $sformatf("%s: trap after reset", what));
      expect_after(kind, first, csrs, what);

      // The comparisons mean something only when the model knows every word.
      for (int r = 0; r < ROWS; r++) begin
        row_data_t data;
        row_data_t known;
        void'(env.model.get_row_mask(N_IN_TILES, r, known));
        require(known == '1, $sformatf("%s: the model does not know C0 row %0d", what, r));
        require(result_of(reads[r], data), $sformatf(
                "%s: no READC result for C0 row %0d", what, r));
        void'(env.model.mem_read_mask(stored + addr_t'(r * ROW_BYTES), known));
        require(known == '1, $sformatf("%s: the model does not know stored row %0d", what, r));
      end
      require(env.issue_of.exists(again) && env.issue_of.exists(reads[0]) &&
              env.issue_of[reads[0]] - env.issue_of[again] == MMA_TO_C_READABLE, $sformatf(
              "%s: READC of C0 right behind the MMA after reset did not issue at t+%0d",
              what,
              MMA_TO_C_READABLE
              ));
      if (!fp()) expect_csr(fflags, '0, '1, {what, ", FFLAGS after the INT MMA"});
      else expect_csr(fflags, '0, 32'h4, {what, ", FFLAGS invalid after the FP MMA"});
      env.sb.compare_memory();
      require_compared(ROWS);
    endtask
  endclass

  // RESET AT EVERY CYCLE OF AN MMA
  // The cut of reset_mma for every reset start from the issue cycle to t+22, in one format.
  // The reset length and the first op after it change from round to round, and a ZERO
  // offered first clears C0, so a write-back of the cut op after the reset would show.
  class reset_cut_sweep_test extends reset_mma_test;
    int lengths[$];
    int rounds_of[string];

    function new(mxu_tb_env env, string name, fmt_e fmt, int reset_lengths[$]);
      super.new(env, name, 0, fmt, FIRST_CSRR);
      lengths = reset_lengths;
      zero_c  = 0;
    endfunction

    function void count(string what);
      if (!rounds_of.exists(what)) rounds_of[what] = 0;
      rounds_of[what]++;
    endfunction

    task body();
      int shift = int'(fmt);
      watch_results();
      fork
        monitor();
      join_none

      for (offset = 0; offset <= MMA_TO_C_READABLE; offset++) begin
        length = lengths[(offset+shift)%lengths.size()];
        kind   = first_e'((offset + shift) % FIRST_KINDS);
        cut_round();
        count($sformatf("%0d-cycle reset", length));
        count($sformatf("first op %s", kind.name()));
      end
      foreach (rounds_of[what]) $display("rounds with %-20s %0d", what, rounds_of[what]);
      foreach (lengths[n]) begin
        require(rounds_of.exists($sformatf("%0d-cycle reset", lengths[n])), $sformatf(
                "no round with a %0d-cycle reset", lengths[n]));
      end
      require(rounds_of.size() == lengths.size() + FIRST_KINDS,
              "not every first op kind was offered after a reset");
    endtask
  endclass

  // RESET IN LOAD AND STORE TRAFFIC
  // Three overlapping LOADs, one with a faulted row, and two STOREs queued behind them run
  // under request backpressure and are cut by a reset, one a round. The LSU answers as
  // drawn, holds every response from the first offer to the first cycle after the reset, so
  // that the tags run out, or holds them from the first reset cycle to 8 cycles after the
  // reset. Rounds that hold every response are cut at points spread over the traffic. The
  // others are cut a few cycles after the first STORE request, except two that are cut two
  // cycles after the faulted response. The program after the reset loads the tiles of the cut LOADs from other data and stores
  // them. When it starts with a ZERO of C1, the STORE of C1 behind it reads the tile while
  // old responses of the cut LOAD of C1 still arrive, so one that reached the tile shows.
  class reset_mem_test extends mxu_reset_base_test;
    int lengths[$];
    int points;  // rounds with a reset
    int tally[string];
    string required[$];
    int rounds;
    first_e kind;  // first op after the reset of this round
    int first_request = -1;  // first LSU request after the last reset
    int first_mem_idle = -1;  // first cycle out of reset with i_mem_idle high
    int store_cuts;  // rounds whose reset came inside the rows of a STORE
    int store_aims;

    function new(mxu_tb_env env, string name, int reset_lengths[$], int points);
      super.new(env, name);
      lengths = reset_lengths;
      this.points = points;
      required = '{
          "request held across the reset edge",
          "request taken in the last cycle",
          "every tag outstanding",
          "LOAD part requested",
          "STORE part sent",
          "fault freeze, trap pending",
          "ready high in a reset cycle",
          "response in a reset cycle",
          "old response in the first cycle after",
          "i_mem_idle high in the first cycle after",
          "i_mem_idle low in the first cycle after",
          "old C1 responses behind a ZERO of C1",
          "first op FIRST_CSRR",
          "first op FIRST_CSRW",
          "first op FIRST_LOAD",
          "first op FIRST_ZERO"
      };
      foreach (lengths[n]) required.push_back($sformatf("%0d-cycle reset", lengths[n]));
    endfunction

    function void count(string what);
      if (!tally.exists(what)) tally[what] = 0;
      tally[what]++;
    endfunction

    // MONITOR
    function void watch_cycle();
      if (last_rst_n && first_after >= 0) begin
        if (env.s_req_valid && first_request < 0) first_request = env.cycle;
      end
      if (env.rst_n && env.lsu.idle && first_mem_idle < 0) first_mem_idle = env.cycle + 1;
    endfunction

    function void before_reset();
      if (env.s_req_valid && env.req_waiting) count("request held across the reset edge");
      if (env.s_req_valid && !env.req_waiting) count("request taken in the last cycle");
      if (env.lsu.open_q.size() > 0) count("responses outstanding");
      if (env.lsu.open_q.size() + int'(env.lsu.rsp_valid) >= OUTSTANDING_REQUESTS) begin
        count("every tag outstanding");
      end
      if (env.sb.freeze_cycle >= 0 && !env.sb.trap_open) count("fault freeze, trap pending");
      if (env.sb.trap_open) count("trap pulsed, no flush yet");
      foreach (env.sb.mem_q[n]) begin
        if (env.sb.mem_q[n].next_row > int'(env.sb.mem_q[n].u.row) &&
            env.sb.mem_q[n].next_row < ROWS) begin
          if (env.sb.mem_q[n].u.op == OP_STORE) store_cuts++;
          count((env.sb.mem_q[n].u.op == OP_STORE) ? "STORE part sent" : "LOAD part requested");
        end
      end
    endfunction

    function void in_reset();
      if (env.lsu.ready) count("ready high in a reset cycle");
      if (env.lsu.rsp_valid) count("response in a reset cycle");
      if (env.lsu.rsp_valid && env.lsu.rsp.fault) count("faulted response in a reset cycle");
    endfunction

    // An old read of the C1 source is still to be answered.
    function bit c1_response_due();
      addr_t low = MEM_SOURCE_AREA + 64'h1000;
      foreach (env.lsu.open_q[n]) begin
        if (!env.lsu.open_q[n].write && env.lsu.open_q[n].addr >= low &&
            env.lsu.open_q[n].addr < low + 64'h1000) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function void after_reset();
      first_request  = -1;
      first_mem_idle = env.lsu.idle ? env.cycle + 1 : -1;
      if (kind == FIRST_ZERO && c1_response_due()) begin
        count("old C1 responses behind a ZERO of C1");
      end
      if (env.lsu.rsp_valid) count("old response in the first cycle after");
      if (env.lsu.idle) count("i_mem_idle high in the first cycle after");
      else count("i_mem_idle low in the first cycle after");
    endfunction

    // TILE IMAGES
    function void image(ref row_data_t rows[ROWS], input int tile);
      foreach (rows[r]) rows[r] = rand_row();
    endfunction

    // Writes fresh rows at three 4 KiB slots from base, enough for a 128-byte stride
    function void fill(addr_t base);
      for (int slot = 0; slot < 3; slot++) begin
        for (int r = 0; r < 2 * ROWS; r++) begin
          env.mem_write(base + addr_t'(slot) * 64'h1000 + addr_t'(r * ROW_BYTES), rand_row());
        end
      end
    endfunction

    // THE TRAFFIC
    // The STORE destinations hold known bytes, so rows that a cut STORE never sent are
    // compared with them.
    function void push_traffic();
      for (int r = 0; r < 2 * 64; r++) begin
        env.mem_write(MEM_SINK_AREA + addr_t'(r * ROW_BYTES), rand_row());
      end
      fill(MEM_SOURCE_AREA);
      env.lsu.add_fault(MEM_SOURCE_AREA + 64'h1000 + 7 * ROW_BYTES, 4'd5);
      void'(env.push(mk_load(4, MEM_SOURCE_AREA)));
      void'(env.push(mk_load(9, MEM_SOURCE_AREA + 64'h1000, 64, 3)));
      void'(env.push(mk_load(5, MEM_SOURCE_AREA + 64'h2000, 128)));
      void'(env.push(mk_store(0, MEM_SINK_AREA)));
      void'(env.push(mk_store(8, MEM_SINK_AREA + 64'h1000, 192, 6)));
      void'(env.push(mk_csrr(CSR_FFLAGS)));
    endfunction

    // The cut tiles again from other data, and every one of them stored
    function void push_check();
      fill(MEM_FRESH_AREA);
      void'(env.push_after_reset(mk_load(4, MEM_FRESH_AREA)));
      void'(env.push_after_reset(mk_load(9, MEM_FRESH_AREA + 64'h1000, 64, 0)));
      void'(env.push_after_reset(mk_load(5, MEM_FRESH_AREA + 64'h2000, 128)));
      void'(env.push_after_reset(mk_store(4, MEM_CHECK_AREA)));
      void'(env.push_after_reset(mk_store(9, MEM_CHECK_AREA + 64'h1000)));
      void'(env.push_after_reset(mk_store(5, MEM_CHECK_AREA + 64'h2000)));
      void'(env.push_after_reset(mk_store(8, MEM_CHECK_AREA + 64'h3000)));
    endfunction

    // ONE ROUND
    task round(int k, int length, int mode, aim_e aim, output int span);
      int after;
      int csrs[$];
      int start;
      int cut;
      int traps;
      int accept_at;
      string what = $sformatf("reset at offset %0d from %s for %0d cycles, response mode %0d", k,
                              aim.name(), length, mode);

      // The unit is idle and holds the images of this round.
      kind = first_e'(rounds % FIRST_KINDS);
      env.cfg.req_ready_pct = 40;
      env.core.hold = 1'b1;
      push_traffic();
      if (mode == 1) env.lsu.hold_until = env.cycle + 100000;
      env.wait_cycles(1);
      env.core.hold = 1'b0;
      start = env.cycle + 2;

      // without a reset, measures the traffic
      if (k < 0) begin
        env.wait_quiet();
        span = env.cycle - start;
        env.cfg.req_ready_pct = 100;
        return;
      end

      // A reset set now begins two cycles later.
      if (aim == AIM_OFFER) begin
        while (env.cycle < start + k - 2) env.wait_cycles(1);
      end else begin
        int seen = -1;
        while (seen < 0 && env.cycle < start + AIM_LIMIT) begin
          env.wait_cycles(1);
          if (aim == AIM_STORE && env.s_req_valid && env.s_req.write) seen = env.cycle;
          if (aim == AIM_FAULT) seen = env.sb.freeze_cycle;
        end
        if (seen < 0) begin
          fail($sformatf("%s: no %s within %0d cycles", what, aim.name(), AIM_LIMIT));
          return;
        end
        while (env.cycle < seen + k) env.wait_cycles(1);
        store_aims += int'(aim == AIM_STORE);
      end
      cut = env.cycle + 2;
      after = push_after(kind, csrs);
      push_check();
      env.reset_left = length;
      if (mode == 1) env.lsu.hold_until = cut + length;
      if (mode == 2) env.lsu.hold_until = cut + length + 8;
      while (env.cycle < cut + length) env.wait_cycles(1);
      require(reset_start == cut, $sformatf(
              "%s: reset began %0d cycles after it was set, expected 2", what,
              reset_start - cut + 2));
      require(env.reset_end_cycle == cut + length, $sformatf(
              "%s: reset did not end as planned", what));
      require(first_after == env.reset_end_cycle, $sformatf(
              "%s: first cycle after reset not seen", what));
      traps = env.trap_cycles.size();
      env.cfg.req_ready_pct = 100;
      env.wait_quiet();

      accept_at = env.accept_of.exists(after) ? env.accept_of[after] : -1;
      require(accept_at == env.reset_end_cycle, $sformatf(
              "%s: first op after reset taken %0d cycles after reset ended", what,
              accept_at - env.reset_end_cycle));
      require(env.trap_cycles.size() == traps, $sformatf("%s: trap after reset", what));
      require(first_request >= 0 && first_mem_idle >= 0 && first_request >= first_mem_idle,
              $sformatf("%s: first request after reset in %0d, i_mem_idle first high in %0d",
                        what, first_request, first_mem_idle));
      if (first_request == first_mem_idle) count("request in the first cycle of i_mem_idle");
      expect_after(kind, after, csrs, what);

      // Every stored row of the program after the reset must be known to the model.
      for (int slot = 0; slot < 4; slot++) begin
        for (int r = 0; r < ROWS; r++) begin
          row_data_t known;
          void'(env.model.mem_read_mask(MEM_CHECK_AREA + addr_t'(slot) * 64'h1000 +
                                        addr_t'(r * ROW_BYTES), known));
          require(known == '1, $sformatf("%s: the model does not know row %0d of check slot %0d",
                                         what, r, slot));
        end
      end
      env.sb.compare_memory();
      require_compared(4 * ROWS);
      count($sformatf("first op %s", kind.name()));
      count($sformatf("%0d-cycle reset", length));
      if (env.trace) $display("%0d %s done", env.cycle, what);
      rounds++;
    endtask

    task body();
      int span;
      int step;
      int cuts[$];
      uop_t loads[$];
      watch_results();
      fork
        monitor();
      join_none
      env.ready_in_reset      = 1'b1;
      env.cfg.lat_min         = 4;
      env.cfg.lat_max         = 40;
      env.cfg.ready_burst_max = 6;
      env.cfg.gap_pct         = 0;

      images(loads);
      foreach (loads[n]) void'(env.push(loads[n]));
      settle();
      round(-1, 0, 0, AIM_OFFER, span);
      $display("traffic runs %0d cycles without a reset", span);
      require(env.trap_cycles.size() == 1, "the traffic did not trap once without a reset");
      settle();

      // The first reset meets the first offer, before any request. The later points move
      // with the seed, so two seeds cover different cycles.
      step = (span + 4 + points - 1) / points;
      cuts.push_back(1);
      for (int k = 2 + $urandom_range(step - 1, 0); k <= span + 4; k += step) cuts.push_back(k);
      // Every fourth round holds every response and keeps the spread point, because no STORE
      // is sent before its reset. It also offers a ZERO of C1 first, so old responses of C1
      // meet it.
      foreach (cuts[n]) begin
        int unused;
        int mode = (n % 4 == 3) ? 1 : (n % 4 == 2) ? 2 : 0;
        int length = lengths[n%lengths.size()];
        if (n == 0 || mode == 1) begin
          round(cuts[n], length, mode, AIM_OFFER, unused);
        end else if (n == 2 || n == 6) begin
          round(0, length, mode, AIM_FAULT, unused);
        end else begin
          round($urandom_range(STORE_AIM_MAX, STORE_AIM_MIN), length, mode, AIM_STORE, unused);
        end
        settle();
      end

      foreach (tally[what]) $display("tally %-42s %0d", what, tally[what]);
      foreach (required[n]) begin
        require(tally.exists(required[n]), $sformatf("no round with %s", required[n]));
      end
      $display("%0d rounds, traffic of %0d cycles", rounds, span);
      $display("rounds cut inside the rows of a STORE: %0d of %0d, %0d of them aimed at it",
               store_cuts, rounds, store_aims);
      $display("rows of cut STOREs never sent and compared with their old bytes: %0d",
               env.model.unsent_rows);
      require(2 * store_cuts > rounds, $sformatf(
              "only %0d of %0d rounds cut a STORE inside its rows", store_cuts, rounds));
      require(env.model.unsent_rows > 0, "no row of a cut STORE was left unsent and compared");
    endtask
  endclass

endpackage
