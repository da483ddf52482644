// Top-level tests aimed at cover bins that the other tests leave empty.
package mxu_tb_cover_tests_pkg;
  import mxu_pkg::*;
  import mxu_tb_pkg::*;
  import mxu_tb_tests_pkg::*;

  localparam addr_t COVER_AREA = 64'h6800_0000;

  // Every tag in flight under a slow LSU
  class cover_all_tags_test extends fault_test;
    function new(mxu_tb_env env);
      super.new(env, "cover_all_tags");
    endfunction

    task body();
      preload_all();
      zero_all_c();
      settle();
      env.cfg.lat_min  = 60;
      env.cfg.lat_max  = 90;
      env.lsu.max_open = 0;
      for (int n = 0; n < 6; n++) env.load_random_tile(n, COVER_AREA + addr_t'(n) * 64'h1000);
      void'(env.push(mk_mma(0, 0, 5, FMT_INT8)));
      void'(env.push(mk_readc(0, 11)));
      settle();
      $display("most requests outstanding: %0d", env.lsu.max_open);
      require(env.lsu.max_open == OUTSTANDING_REQUESTS, $sformatf(
              "at most %0d requests outstanding, expected %0d", env.lsu.max_open,
              OUTSTANDING_REQUESTS));
    endtask
  endclass

  // LOAD and STORE of the reserved tiles 12 to 15 between ordinary ops
  class cover_reserved_tiles_test extends fault_test;
    function new(mxu_tb_env env);
      super.new(env, "cover_reserved_tiles");
    endfunction

    task body();
      int issued_before;
      preload_all();
      zero_all_c();
      settle();
      issued_before = env.sb.issues;
      for (int tile = N_TILES; tile < 16; tile++) begin
        void'(env.push(
            mk_store(tile, COVER_AREA + addr_t'(tile) * 64'h1000, 64, tile % 2 ? 15 : 0)
        ));
        void'(env.push(mk_mma(tile % N_C_TILES, tile % 8, (tile + 1) % 8, FMT_INT8)));
        void'(env.push(mk_load(tile, COVER_AREA + addr_t'(tile) * 64'h1000, 64, tile % 3 ? 7 : 0)));
        void'(env.push(
            mk_store(8 + tile % N_C_TILES, COVER_AREA + 64'h10_0000 + addr_t'(tile) * 64'h400)
        ));
      end
      settle();
      require(env.sb.issues - issued_before == 16, $sformatf(
              "%0d ops issued, expected 16", env.sb.issues - issued_before));
    endtask
  endclass

  // A flush that meets the trap pulse in its own cycle
  class cover_flush_trap_test extends fault_test;
    function new(mxu_tb_env env);
      super.new(env, "cover_flush_trap");
    endfunction

    task body();
      int hits = 0;
      preload_all();
      zero_all_c();
      settle();
      for (int offset = 0; offset < 10; offset++) begin
        addr_t base = COVER_AREA + 64'h20_0000 + addr_t'(offset) * 64'h1000;
        addr_t faulting = base + 15 * ROW_BYTES;
        int response = -1;
        int traps = env.trap_cycles.size();
        for (int r = 0; r < ROWS; r++) env.mem_write(base + addr_t'(r * ROW_BYTES), rand_row());
        env.lsu.add_fault(faulting, 4'd8);
        env.lsu.latency_once[faulting] = 40;
        void'(env.push(mk_load(1, base)));
        void'(env.push(mk_mma(1, 1, 2, FMT_INT8)));
        void'(env.push(mk_readc(1, 2)));

        // The last row answers at its due cycle, because every other row is answered by then.
        while (response < 0) begin
          env.wait_cycles(1);
          foreach (env.lsu.open_q[n])
          if (env.lsu.open_q[n].addr == faulting) response = env.lsu.open_q[n].due;
        end
        env.core.flush_at = response + offset;
        settle();
        require(env.trap_cycles.size() == traps + 1, "no trap in the round");
        foreach (env.flush_cycles[n]) if (env.flush_cycles[n] == env.trap_cycles[$]) hits++;
      end
      require(hits > 0, "no flush met the trap cycle");
    endtask
  endclass

endpackage
