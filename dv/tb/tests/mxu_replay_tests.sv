// Top-level tests that replay the rejected protocol-model traces against the design.
package mxu_tb_replay_tests_pkg;
  import mxu_pkg::*;
  import mxu_ref_pkg::*;
  import mxu_tb_pkg::*;
  import mxu_tb_tests_pkg::*;

  localparam addr_t REPLAY_AREA = 64'h7000_0000;  // fresh tile images, 4 KiB apart
  localparam int LSU_LATENCY_MIN = 4;
  localparam int LATE = 90;  // latency that keeps an op outstanding

  // SHARED
  virtual class replay_test extends fault_test;
    int done_cycle[id_t];  // last done report of each id
    id_t issued_id[int];  // id of the last issue of each program number
    id_t first_id[int];  // id of the first issue of each program number
    id_t trap_ids[$];
    int done_order[$];  // program numbers in done-report order

    function new(mxu_tb_env env, string name);
      super.new(env, name);
    endfunction

    function addr_t replay_image(int index);
      return REPLAY_AREA + addr_t'(index) * 64'h1000;
    endfunction

    // Port events the scoreboard does not keep
    task monitor();
      forever begin
        @(env.tick);
        if (env.s_issued_op != null) begin
          issued_id[env.s_issued_op.number] = env.s_issued_op.u.id;
          if (!first_id.exists(env.s_issued_op.number)) begin
            first_id[env.s_issued_op.number] = env.s_issued_op.u.id;
          end
        end
        if (env.s_done_valid) begin
          int latest = -1;
          done_cycle[env.s_done.id] = env.cycle;
          foreach (issued_id[n]) if (issued_id[n] == env.s_done.id) latest = n;
          done_order.push_back(latest);
        end
        if (env.s_trap_valid) trap_ids.push_back(env.s_trap_id);
      end
    endtask

    // Monitor on, every tile loaded and every C zeroed
    task prepare();
      fork
        monitor();
      join_none
      preload_all();
      zero_all_c();
      settle();
    endtask

    function void fast_rows(addr_t base, int latency = LSU_LATENCY_MIN);
      for (int r = 0; r < ROWS; r++) env.lsu.latency_once[base+addr_t'(r*ROW_BYTES)] = latency;
    endfunction

    function int issue_cycle(int number);
      return env.issue_of.exists(number) ? env.issue_of[number] : -1;
    endfunction
  endclass

  // Fault on a LOAD, flush before the trap, younger LOAD and MMA on the tile queued
  class replay_flush_early_test extends replay_test;
    localparam int OFFSETS[4] = '{0, 1, 3, 10};

    function new(mxu_tb_env env);
      super.new(env, "replay_flush_early");
    endfunction

    task body();
      prepare();
      foreach (OFFSETS[round]) begin
        int first_load;
        int second_load;
        int mma;
        int flush_cycle;
        addr_t image = replay_image(round);

        env.lsu.add_fault(image + addr_t'(ROW_BYTES), 4'd5);
        env.lsu.latency_once[image+addr_t'(ROW_BYTES)] = LSU_LATENCY_MIN;
        env.lsu.latency_once[image+15*ROW_BYTES] = LATE;
        env.load_random_tile(0, image);
        first_load = env.core.numbers - 1;
        env.load_random_tile(0, replay_image(8 + round));
        second_load = env.core.numbers - 1;
        mma = env.push(mk_mma(round % 4, 0, 1, FMT_INT8));
        void'(env.push(mk_mma((round + 1) % 4, 2, 0, FMT_INT8)));

        // flush OFFSETS cycles after the fault response reaches the unit
        while (env.sb.freeze_cycle < 0) env.wait_cycles(1);
        env.core.flush_at = env.sb.freeze_cycle + 2 + OFFSETS[round];
        while (env.cycle < env.sb.freeze_cycle + 2 + OFFSETS[round]) env.wait_cycles(1);
        flush_cycle = env.flush_cycles.size() > 0 ? env.flush_cycles[$] : -1;
        require(flush_cycle == env.sb.freeze_cycle + 2 + OFFSETS[round], $sformatf(
                "round %0d: flush in cycle %0d, planned %0d",
                round,
                flush_cycle,
                env.sb.freeze_cycle + 2 + OFFSETS[round]
                ));
        require(env.trap_cycles.size() == round, $sformatf(
                "round %0d: the trap came before the early flush", round));
        settle();

        require(env.trap_cycles.size() == round + 1, $sformatf(
                "round %0d: %0d traps, expected %0d", round, env.trap_cycles.size(), round + 1));
        if (env.trap_cycles.size() == round + 1) begin
          int trap_cycle = env.trap_cycles[round];
          require(trap_ids[round] == first_id[first_load], $sformatf(
                  "round %0d: trap names id %0d, the faulted LOAD is id %0d",
                  round,
                  trap_ids[round],
                  first_id[first_load]
                  ));
          require(issue_cycle(mma) > trap_cycle, $sformatf(
                  "round %0d: MMA on the faulted tile issued in %0d, trap in %0d",
                  round,
                  issue_cycle(
                      mma
                  ),
                  trap_cycle
                  ));
          require(issue_cycle(second_load) > issue_cycle(first_load), $sformatf(
                  "round %0d: second LOAD issued in %0d, ahead of the replay in %0d",
                  round,
                  issue_cycle(
                      second_load
                  ),
                  issue_cycle(
                      first_load
                  )
                  ));
          require(issue_cycle(first_load) > trap_cycle, $sformatf(
                  "round %0d: the faulted LOAD was not replayed after the trap", round));
        end
      end
      check_registers();
      settle();
    endtask
  endclass

  // LOAD into a tile that the previous MMA reads, with the shortest LSU latency
  class replay_war_short_test extends replay_test;
    function new(mxu_tb_env env);
      super.new(env, "replay_war_short");
    endfunction

    task body();
      prepare();
      for (int round = 0; round < 6; round++) begin
        int mma;
        int load;
        int a = (round % 3 == 1) ? 2 : 0;
        int b = (round % 3 == 0) ? 1 : 0;
        addr_t image = replay_image(round);

        // every row of the LOAD answers in the minimum time
        fast_rows(image);
        if (round >= 3) void'(env.push(mk_mma(3, 4, 5, FMT_INT8)));
        mma = env.push(mk_mma(round % 3, a, b, (round % 2 == 1) ? FMT_INT4 : FMT_INT8));
        env.load_random_tile(0, image);
        load = env.core.numbers - 1;
        void'(env.push(mk_mma((round + 1) % 3, 0, 0, FMT_INT8)));
        void'(env.push(mk_readc(round % 3, round)));
        settle();

        require(issue_cycle(mma) >= 0 && issue_cycle(load) >= 0, $sformatf(
                "round %0d: the MMA or the LOAD did not issue", round));
        require(issue_cycle(load) >= issue_cycle(mma) + 15, $sformatf(
                "round %0d: LOAD into tile 0 issued at t+%0d of the MMA reading it",
                round,
                issue_cycle(
                    load
                ) - issue_cycle(
                    mma
                )
                ));
        $display("round %0d: LOAD issued at t+%0d", round, issue_cycle(load) - issue_cycle(mma));
      end
      require(env.lsu.faults == 0, "unexpected LSU fault");
    endtask
  endclass

  // STORE and then LOAD of the same rows, with the shortest LSU latency for the LOAD
  class replay_store_load_test extends replay_test;
    function new(mxu_tb_env env);
      super.new(env, "replay_store_load");
    endfunction

    task body();
      prepare();
      for (int round = 0; round < 4; round++) begin
        int store;
        int load;
        int writes;
        addr_t spot = replay_image(round);
        id_t store_id;

        // old bytes differ from the stored tile
        for (int r = 0; r < ROWS; r++) env.mem_write(spot + addr_t'(r * ROW_BYTES), rand_row());
        settle();
        if (round >= 2) env.lsu.latency_once[spot+addr_t'(((round*5)%16)*64)] = 40;
        writes = env.lsu.writes;
        store  = env.push(mk_store(1, spot));
        load   = env.push(mk_load(2, spot));
        void'(env.push(mk_mma(round % 4, 2, 3, FMT_INT8)));
        void'(env.push(mk_readc(round % 4, 7)));

        // The latency is keyed by address, so it is set once the STORE rows went out.
        while (env.lsu.writes < writes + ROWS) env.wait_cycles(1);
        fast_rows(spot);
        settle();

        require(issued_id.exists(store) && issue_cycle(load) >= 0, $sformatf(
                "round %0d: the STORE or the LOAD did not issue", round));
        if (issued_id.exists(store)) begin
          store_id = issued_id[store];
          require(done_cycle.exists(store_id) && issue_cycle(load) > done_cycle[store_id],
                  $sformatf(
                  "round %0d: LOAD issued in %0d, STORE done in %0d",
                  round,
                  issue_cycle(
                      load
                  ),
                  done_cycle.exists(
                      store_id
                  ) ? done_cycle[store_id] : -1
                  ));
        end
      end
      env.sb.compare_memory();
      require_compared(64);
    endtask
  endclass

  // Two overlapping LOADs fault, the younger fault reaches the unit first
  class replay_two_faults_younger_first_test extends replay_test;
    function new(mxu_tb_env env);
      super.new(env, "replay_two_faults_younger_first");
    endfunction

    task body();
      prepare();
      for (int round = 0; round < 3; round++) begin
        int older;
        int younger;
        int trap_cycle;
        addr_t older_image = replay_image(2 * round);
        addr_t younger_image = replay_image(2 * round + 1);
        int older_row = (round == 2) ? 0 : 1;
        int first_done = done_order.size();
        int younger_row = (round == 1) ? 0 : 1;

        env.lsu.add_fault(older_image + addr_t'(older_row * ROW_BYTES), 4'd3);
        env.lsu.latency_once[older_image+addr_t'(older_row*ROW_BYTES)] = LATE;
        env.lsu.add_fault(younger_image + addr_t'(younger_row * ROW_BYTES), 4'd11);
        fast_rows(younger_image);
        env.load_random_tile(round, older_image);
        older = env.core.numbers - 1;
        env.load_random_tile(round + 3, younger_image);
        younger = env.core.numbers - 1;
        void'(env.push(mk_mma(round, round, round + 3, FMT_INT8)));
        void'(env.push(mk_readc(round, 0)));
        settle();

        require(env.trap_cycles.size() == round + 1, $sformatf(
                "round %0d: %0d traps, expected %0d", round, env.trap_cycles.size(), round + 1));
        require(done_order.size() >= first_done + 2, $sformatf(
                "round %0d: %0d done reports", round, done_order.size() - first_done));
        if (done_order.size() >= first_done + 2) begin
          require(done_order[first_done] == younger && done_order[first_done+1] == older, $sformatf(
                  "round %0d: the younger LOAD did not report done first", round));
        end
        if (trap_ids.size() > round) begin
          require(trap_ids[round] == first_id[older], $sformatf(
                  "round %0d: trap names id %0d, the older LOAD is id %0d",
                  round,
                  trap_ids[round],
                  first_id[older]
                  ));
        end
        check_registers();
        settle();
      end
    endtask
  endclass

endpackage
