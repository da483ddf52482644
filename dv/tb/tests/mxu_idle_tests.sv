// Top-level test of the cycle in which o_idle rises after one op on an idle unit.
package mxu_tb_idle_tests_pkg;
  import mxu_pkg::*;
  import mxu_tb_pkg::*;
  import mxu_tb_tests_pkg::*;

  localparam addr_t IDLE_AREA = 64'h7000_0000;  // one 4 KiB image per case
  localparam int QUIET_BEFORE = 4;  // idle cycles required ahead of each offer
  localparam int LATENCIES[2] = '{4, 25};
  localparam int MMA_BUSY = 22;  // MMA in flight from t to t+21
  localparam int MMA_INTERVAL = 16;

  class idle_timing_test extends fault_test;
    bit idle_at[int];  // o_idle by cycle
    int done_cycles[$];
    int images;

    function new(mxu_tb_env env);
      super.new(env, "idle_timing");
    endfunction

    task watch();
      forever begin
        @(env.tick);
        idle_at[env.cycle] = env.s_idle;
        if (env.s_done_valid) done_cycles.push_back(env.cycle);
      end
    endtask

    function addr_t next_image();
      return IDLE_AREA + addr_t'(images++) * 64'h1000;
    endfunction

    task start_case();
      settle();
      done_cycles.delete();
    endtask

    // First cycle after the accept with o_idle high, or -1
    function int first_high(int accept);
      for (int c = accept + 1; c <= env.cycle; c++) if (idle_at.exists(c) && idle_at[c]) return c;
      return -1;
    endfunction

    // Accept and first issue of an op, taken before a replay can overwrite them
    task track(int number, output int accept, output int issue);
      env.wait_issue(number, issue);
      accept = env.accept_of.exists(number) ? env.accept_of[number] : -1;
    endtask

    // The op was offered to an idle unit, and o_idle must stay low from the cycle after its
    // accept until exactly the expected cycle.
    function void check_rise(string label, int accept, int issue, int expected);
      int seen;
      if (accept < 0 || issue < 0) begin
        fail($sformatf("%s: accepted in %0d, issued in %0d", label, accept, issue));
        return;
      end
      for (int c = accept - QUIET_BEFORE; c <= accept; c++) begin
        require(idle_at.exists(c) && idle_at[c], $sformatf(
                "%s: o_idle low in cycle %0d, before the offer in %0d", label, c, accept));
      end
      require(issue >= accept + 2, $sformatf(
              "%s: issued in %0d, accepted in %0d", label, issue, accept));
      seen = first_high(accept);
      $display("%s: accepted %0d, issued %0d, o_idle high in %0d, expected %0d", label, accept,
               issue, seen, expected);
      require(seen == expected, $sformatf(
              "%s: accepted in %0d, issued in %0d, o_idle high first in %0d, expected %0d", label,
              accept, issue, seen, expected));
    endfunction

    function int last_done(string label);
      require(done_cycles.size() > 0, $sformatf("%s: no done report", label));
      return done_cycles.size() > 0 ? done_cycles[$] : -1;
    endfunction

    // Trap and core flush of the last case, the flush being the first one after the trap
    function void trap_and_flush(string label, int traps_before, output int trap, output int flush);
      trap  = -1;
      flush = -1;
      if (env.trap_cycles.size() != traps_before + 1) begin
        fail($sformatf("%s: %0d traps, expected 1", label, env.trap_cycles.size() - traps_before));
        return;
      end
      trap = env.trap_cycles[$];
      foreach (env.flush_cycles[n]) begin
        if (flush < 0 && env.flush_cycles[n] > trap) flush = env.flush_cycles[n];
      end
      require(flush > trap, $sformatf("%s: no flush after the trap in %0d", label, trap));
    endfunction

    task single(string label, uop_t u, int after_issue);
      int accept;
      int issue;
      start_case();
      track(env.push(u), accept, issue);
      settle();
      check_rise(label, accept, issue, issue + after_issue);
    endtask

    // MMA with a CSRR behind it, the CSRR flushed while queued
    task flush_queued(int offset);
      string label = $sformatf("flush at t+%0d", offset);
      int mma;
      int csrr;
      int accept;
      int issue;
      start_case();
      mma  = env.push(mk_mma(2, 6, 7, FMT_INT8));
      csrr = env.push(mk_csrr(CSR_FFLAGS));
      while (!env.accept_of.exists(csrr)) env.wait_cycles(1);

      // Hold the re-sent CSRR back, so that the rise follows the MMA alone.
      env.core.hold = 1'b1;
      track(mma, accept, issue);
      env.core.flush_at = issue + offset;
      while (env.cycle < issue + MMA_BUSY + 6) env.wait_cycles(1);
      require(env.flush_cycles.size() > 0 && env.flush_cycles[$] == issue + offset, $sformatf(
              "%s: flush not in cycle %0d", label, issue + offset));
      require(!env.issue_of.exists(csrr), $sformatf("%s: the flushed CSRR issued", label));
      check_rise(label, accept, issue, issue + MMA_BUSY);
      for (int c = issue + MMA_BUSY; c < env.cycle; c++) begin
        require(idle_at[c], $sformatf("%s: o_idle low in cycle %0d with nothing queued", label, c));
      end
      env.core.hold = 1'b0;
      settle();
    endtask

    task body();
      int first;
      int second;
      int number;
      int accept;
      int issue;
      int queued;
      int done;
      int trap;
      int flush;
      int traps_before;

      env.cfg.gap_pct = 0;
      env.cfg.flush_per_mille = 0;
      env.cfg.fault_per_mille = 0;
      env.cfg.lat_shape = LAT_UNIFORM;
      env.cfg.trap_flush_max = 6;
      fork
        watch();
      join_none
      preload_all();
      zero_all_c();

      // MMA in every format
      foreach (ALL_FMTS[f]) begin
        single($sformatf("MMA %s", ALL_FMTS[f].name()), mk_mma(f, 2 * f, 2 * f + 1, ALL_FMTS[f]),
               MMA_BUSY);
      end

      // chained pair on C1
      start_case();
      first  = env.push(mk_mma(1, 2, 3, FMT_INT8));
      second = env.push(mk_mma(1, 4, 5, FMT_INT8));
      track(first, accept, issue);
      settle();
      require(env.issue_of[second] - env.issue_of[first] == MMA_INTERVAL, $sformatf(
              "chained MMAs issued %0d cycles apart", env.issue_of[second] - env.issue_of[first]));
      check_rise("MMA pair", accept, issue, env.issue_of[second] + MMA_BUSY);

      // single-cycle and result ops
      single("ZERO", mk_zero(3), 1);
      single("CSRW", mk_csrw(CSR_CFG, 1), 1);
      single("CSRR", mk_csrr(CSR_ID), 2);
      single("READC", mk_readc(0, 5), 2);

      // LOAD and STORE at a fixed LSU latency
      foreach (LATENCIES[n]) begin
        env.cfg.lat_min = LATENCIES[n];
        env.cfg.lat_max = LATENCIES[n];
        start_case();
        env.load_random_tile(6, next_image());
        track(env.core.numbers - 1, accept, issue);
        settle();
        check_rise($sformatf("LOAD latency %0d", LATENCIES[n]), accept, issue,
                   last_done("LOAD") + 1);

        start_case();
        track(env.push(mk_store(9, next_image())), accept, issue);
        settle();
        check_rise($sformatf("STORE latency %0d", LATENCIES[n]), accept, issue,
                   last_done("STORE") + 1);
      end
      env.cfg.lat_min = 4;
      env.cfg.lat_max = 30;

      // LOAD faulting on row 9, nothing behind it
      start_case();
      traps_before = env.trap_cycles.size();
      begin
        addr_t image = next_image();
        env.lsu.add_fault(image + 9 * ROW_BYTES, 4'd3);
        env.load_random_tile(4, image);
      end
      track(env.core.numbers - 1, accept, issue);
      settle();
      trap_and_flush("faulted LOAD", traps_before, trap, flush);
      done = done_cycles.size() > 0 ? done_cycles[0] : -1;
      require(trap >= done + 2, $sformatf(
              "faulted LOAD: trap in %0d, done report in %0d", trap, done));
      check_rise("faulted LOAD", accept, issue, trap + 1);
      for (int c = trap + 1; c <= flush + 1 && flush > 0; c++) begin
        require(idle_at[c], $sformatf(
                "faulted LOAD: o_idle low in cycle %0d, between the trap in %0d and the flush in %0d",
                c, trap, flush));
      end

      // LOAD faulting on row 2 with a CSRR queued behind it at the trap
      start_case();
      traps_before = env.trap_cycles.size();
      begin
        addr_t image = next_image();
        env.lsu.add_fault(image + 2 * ROW_BYTES, 4'd7);
        env.load_random_tile(5, image);
      end
      number = env.core.numbers - 1;
      queued = env.push(mk_csrr(CSR_FFLAGS));
      track(number, accept, issue);
      settle();
      trap_and_flush("queued at trap", traps_before, trap, flush);
      require(env.issue_of[queued] > flush, $sformatf(
              "queued at trap: CSRR issued in %0d, flush in %0d", env.issue_of[queued], flush));
      check_rise("queued at trap", accept, issue, flush + 1);
      check_registers();
      settle();

      // flush of a queued CSRR, late enough to leave the MMA alone in flight and early
      flush_queued(MMA_BUSY - 1);
      flush_queued(5);

      require_traps(2);
      for (int c = 0; c < 4; c++) void'(env.push(mk_readc(c, 2 * c + 1)));
      settle();
    endtask
  endclass

endpackage
