// Constrained-random top-level tests drawn from the stimulus classes.
package mxu_tb_crand_tests_pkg;
  import mxu_pkg::*;
  import mxu_tb_pkg::*;
  import mxu_tb_tests_pkg::*;

  localparam addr_t IMAGE_AREA = 64'h7800_0000;  // preloaded tile images, 4 KiB apart
  localparam int STREAM_CYCLES = 60000;  // a stream of serialized STOREs under slow LSU draws

  // SHARED STREAM
  virtual class crand_test extends mxu_tb_base_test;
    int ops;
    int kinds[op_e];
    int deps[dep_e];
    int strides[stride_e];
    int bases[base_e];
    int fmts[fmt_e];

    // fault and flush bounds of the drawn configuration, used once c_clean is off
    bit faulty;
    int fault_min;  // per 1000 requests
    int fault_max;
    int flush_min;  // per 1000 cycles
    int flush_max;
    bit faults_both_halves;  // fault rows drawn in rows 0 to 7 and in rows 8 to 15

    function new(mxu_tb_env env, string name, int ops);
      super.new(env, name);
      this.ops = ops;
    endfunction

    function void allow_faults(int fault_min, int fault_max, int flush_min, int flush_max,
                               bit both_halves = 1'b0);
      faulty             = 1'b1;
      this.fault_min     = fault_min;
      this.fault_max     = fault_max;
      this.flush_min     = flush_min;
      this.flush_max     = flush_max;
      faults_both_halves = both_halves;
      env.cfg.c_clean.constraint_mode(0);
    endfunction

    // KNOBS
    // Each test overrides these with its own constraint modes and inline constraints.
    virtual function bit draw_cfg();
      if (!faulty) return env.cfg.randomize();
      return env.cfg.randomize() with {
        fault_per_mille inside {[fault_min : fault_max]};
        flush_per_mille inside {[flush_min : flush_max]};
        faults_both_halves -> fault_rows[7:0] != 0 && fault_rows[15:8] != 0;
      };
    endfunction

    virtual function bit draw_op();
      return env.item.randomize();
    endfunction

    virtual function bit draw_payload(bit accumulator);
      env.payload.c_tile = accumulator;
      return env.payload.randomize();
    endfunction

    // DRAWING
    function void configure();
      if (!draw_cfg()) fail("the LSU configuration could not be drawn");
      $display("configuration: %s", env.cfg.show());
    endfunction

    function void payload_for(int tile);
      if (!draw_payload(tile >= N_IN_TILES)) fail($sformatf("no payload drawn for tile %0d", tile));
    endfunction

    function void preload();
      for (int t = 0; t < N_TILES; t++) begin
        payload_for(t);
        env.load_tile(t, IMAGE_AREA + addr_t'(t) * 64'h1000, env.payload.rows);
      end
    endfunction

    function void push_op();
      if (!draw_op()) begin
        fail($sformatf("draw %0d of the micro-op failed", env.item.draws));
        return;
      end
      if (env.item.kind == OP_LOAD) payload_for(int'(env.item.tile));
      void'(env.push_item());

      kinds[env.item.kind]++;
      deps[env.item.dep]++;
      if (env.item.kind == OP_MMA) fmts[env.item.fmt]++;
      if (env.item.kind inside {OP_LOAD, OP_STORE}) begin
        strides[env.item.stride_class]++;
        bases[env.item.base_class]++;
      end
      if (env.trace) $display("%0d draw %s", env.cycle, env.item.show());
    endfunction

    task stream(int count);
      for (int n = 0; n < count; n++) push_op();
    endtask

    // CHECKS
    function void tally();
      string line = "drawn:";
      foreach (kinds[k]) line = {line, $sformatf(" %s %0d", k.name(), kinds[k])};
      foreach (fmts[f]) line = {line, $sformatf(" %s %0d", f.name(), fmts[f])};
      foreach (deps[d]) line = {line, $sformatf(" %s %0d", d.name(), deps[d])};
      foreach (strides[s]) line = {line, $sformatf(" %s %0d", s.name(), strides[s])};
      foreach (bases[b]) line = {line, $sformatf(" %s %0d", b.name(), bases[b])};
      $display("%s", line);
    endfunction

    // The draws must reach every shape that the test is meant to exercise.
    function void require_all_shapes();
      for (int n = 0; n <= int'(DEP_C_ACCESS); n++) begin
        require(deps.exists(dep_e'(n)), $sformatf("no %s was drawn", dep_e'(n)));
      end
      for (int n = 0; n <= int'(STRIDE_PAGE); n++) begin
        require(strides.exists(stride_e'(n)), $sformatf("no %s was drawn", stride_e'(n)));
      end
      for (int n = 0; n <= int'(BASE_WRAP); n++) begin
        require(bases.exists(base_e'(n)), $sformatf("no %s was drawn", base_e'(n)));
      end
    endfunction

    task body();
      configure();
      preload();
      settle();
      stream(ops);
      env.wait_quiet(STREAM_CYCLES);
      settle();
      tally();
      env.sb.compare_memory();
      require_compared(ROWS);
    endtask
  endclass

  // MIXED INT AND FP STREAM
  class crand_mix_test extends crand_test;
    function new(mxu_tb_env env, string name);
      super.new(env, name, 500);
    endfunction

    task body();
      super.body();
      require_all_shapes();
      foreach (ALL_FMTS[f]) require(fmts.exists(ALL_FMTS[f]), "a format was never drawn");
    endtask
  endclass

  // FP8 STREAM
  class crand_fp_test extends crand_test;
    function new(mxu_tb_env env, string name);
      super.new(env, name, 400);
      env.item.c_fmt_mix.constraint_mode(0);
      env.payload.c_fill_mix.constraint_mode(0);
    endfunction

    virtual function bit draw_op();
      return env.item.randomize() with {kind == OP_MMA -> fmt inside {FMT_E4M3, FMT_E5M2};};
    endfunction

    // FP8 inputs, FP32 C with an occasional zero tile
    virtual function bit draw_payload(bit accumulator);
      env.payload.c_tile = accumulator;
      return env.payload.randomize() with {
        !c_tile -> fill == FILL_FP8;
        c_tile -> fill inside {FILL_FP32, FILL_ZERO};
        c_tile && fill_roll < 90 -> fill == FILL_FP32;
      };
    endfunction

    task body();
      super.body();
      require(fmts.exists(FMT_E4M3) && fmts.exists(FMT_E5M2), "an FP format was never drawn");
      require(!fmts.exists(FMT_INT8) && !fmts.exists(FMT_INT4), "an INT format was drawn");
      require(deps.exists(DEP_FMT_SWITCH), "no format switch was drawn");
    endtask
  endclass

  // MEMORY SHAPES
  // Few MMAs, and every LOAD and STORE off the plain 64-byte stride
  class crand_mem_test extends crand_test;
    function new(mxu_tb_env env, string name);
      super.new(env, name, 300);
      env.item.c_kind_mix.constraint_mode(0);
      env.item.c_stride_mix.constraint_mode(0);
    endfunction

    virtual function bit draw_op();
      return env.item.randomize() with {
        kind inside {OP_MMA, OP_LOAD, OP_STORE, OP_READC};
        kind_roll < 20 -> kind == OP_MMA;
        kind_roll >= 20 && kind_roll < 90 -> kind inside {OP_LOAD, OP_STORE};
        kind_roll >= 90 -> kind == OP_READC;
        stride_class != STRIDE_ROW;
      };
    endfunction

    task body();
      super.body();
      require(kinds.exists(OP_LOAD) && kinds.exists(OP_STORE), "no LOAD or no STORE was drawn");
      require(!strides.exists(STRIDE_ROW), "a 64-byte stride was drawn");
    endtask
  endclass

  // DENSE DEPENDENT STREAM
  // No gaps, a ready LSU and most ops tied to the one before
  class crand_dense_test extends crand_test;
    function new(mxu_tb_env env, string name);
      super.new(env, name, 500);
      env.item.c_kind_mix.constraint_mode(0);
      env.item.chain_pct     = 40;
      env.item.switch_pct    = 20;
      env.item.read_load_pct = 25;
      env.item.load_read_pct = 50;
      env.item.load_c_pct    = 20;
      env.item.c_access_pct  = 60;
    endfunction

    virtual function bit draw_cfg();
      return env.cfg.randomize() with {
        gap_pct == 0;
        req_ready_pct >= 90;
        lat_shape == LAT_UNIFORM;
        reorder_window == N_TAGS;
      };
    endfunction

    virtual function bit draw_op();
      return env.item.randomize() with {
        kind_roll < 55 -> kind == OP_MMA;
        kind_roll >= 55 && kind_roll < 75 -> kind == OP_LOAD;
        kind_roll >= 75 && kind_roll < 85 -> kind == OP_STORE;
        kind_roll >= 85 && kind_roll < 95 -> kind == OP_READC;
        kind_roll >= 95 -> kind == OP_ZERO;
      };
    endfunction

    task body();
      super.body();
      require_all_shapes();
    endtask
  endclass

  // FAULTS AND FLUSHES
  class crand_fault_flush_test extends crand_test;
    function new(mxu_tb_env env, string name);
      super.new(env, name, 400);
      allow_faults(6, 20, 2, 6, 1'b1);
    endfunction

    task body();
      super.body();
      require_traps_and_flushes();
    endtask
  endclass

  // RESETS IN MID-TRAFFIC
  // Each round draws a new configuration and stream, and all but the last end in a
  // reset at a random point. Tiles are undefined after reset, so each round preloads.
  // The core offers the first op of a round in the first cycle after the reset, whatever
  // gap or flush it draws there.
  class crand_reset_test extends crand_test;
    int rounds = 4;
    int busy_resets;

    function new(mxu_tb_env env, string name);
      super.new(env, name, 120);
      allow_faults(0, 6, 0, 3);
      env.core.prompt_after_reset = 1'b1;
    endfunction

    task reset_now();
      bit busy = env.lsu.open_q.size() > 0 || env.core.pending_q.size() > 0;
      busy_resets += int'(busy);
      env.lsu.hold_until = env.cycle + $urandom_range(40, 0);
      // Two cycles at least, or the reset is over before the loop below sees it.
      env.reset_left = $urandom_range(5, 2);
      while (env.rst_n || env.reset_end_cycle >= 0) env.wait_cycles(1);
      $display("%0d reset, traffic in flight %0d", env.cycle, busy);
    endtask

    task body();
      for (int round = 0; round < rounds; round++) begin
        int first;
        int first_issue;

        // A round after a reset is pushed while the unit is still in reset, so its first op
        // can be offered in the first cycle out of it.
        configure();
        env.item.forget();
        first = env.core.numbers;
        preload();
        stream(ops);
        if (round > 0) begin
          int accept_at;
          env.wait_issue(first, first_issue);
          accept_at = env.accept_of.exists(first) ? env.accept_of[first] : -1;
          require(accept_at == env.reset_end_cycle, $sformatf(
                  "round %0d: first op after reset taken %0d cycles after reset ended, expected 0",
                  round, accept_at - env.reset_end_cycle));
        end

        if (round < rounds - 1) begin
          env.wait_cycles($urandom_range(700, 60));
          reset_now();
        end
      end
      settle();
      tally();
      $display("first offers after reset that a drawn gap or flush would have moved: %0d",
               env.core.overrides);
      env.sb.compare_memory();
      require_compared(ROWS);
      require(busy_resets > 0, "no reset met traffic in flight");
    endtask
  endclass

  // STATUS READS IN TRAFFIC
  // Every drawn CSRR reads STATUS, and CSRRs are three times as common as in the
  // default mix, so reads meet the queue at every depth under the drawn gaps.
  class crand_status_test extends crand_test;
    function new(mxu_tb_env env, string name);
      super.new(env, name, 400);
      env.item.kind_pct = '{35, 18, 10, 5, 10, 15, 4, 3};
      allow_faults(0, 6, 0, 3);
    endfunction

    virtual function bit draw_op();
      return env.item.randomize() with {kind == OP_CSRR -> csr_pick == 3'(CSR_STATUS);};
    endfunction

    task body();
      string line = "STATUS reads by count:";
      super.body();
      foreach (env.sb.status_counts[n]) line = {line, $sformatf(" %0d:%0d", n, env.sb.status_counts[n])};
      $display("%s", line);
      require(env.sb.status_reads >= 30, $sformatf(
              "only %0d STATUS reads were compared", env.sb.status_reads));
      require(env.sb.status_counts.num() >= 3, "STATUS reads met fewer than three queue depths");
    endtask
  endclass

endpackage
