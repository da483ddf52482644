// Top-level tests of the matrix unit, selected by name.
package mxu_tb_tests_pkg;
  import mxu_pkg::*;
  import mxu_tb_pkg::*;

  // MEMORY MAP
  localparam addr_t PRELOAD_AREA = 64'h1000_0000;  // tile images, 4 KiB apart
  localparam addr_t RANDOM_AREA = 64'h2000_0000;  // random LOAD and STORE regions
  localparam int RANDOM_REGIONS = 16;
  localparam addr_t REGION_SIZE = 64'h1000;
  localparam addr_t RESULT_AREA = 64'h3000_0000;

  localparam fmt_e ALL_FMTS[4] = '{FMT_INT8, FMT_INT4, FMT_E4M3, FMT_E5M2};

  // SHARED STIMULUS
  virtual class mxu_tb_base_test extends mxu_tb_test;
    function new(mxu_tb_env env, string name);
      super.new(env, name);
    endfunction

    function addr_t tile_image(int tile);
      return PRELOAD_AREA + addr_t'(tile) * 64'h1000;
    endfunction

    // Loads random data into every tile
    function void preload_all(int tiles = N_TILES);
      for (int t = 0; t < tiles; t++) env.load_random_tile(t, tile_image(t));
    endfunction

    function void zero_all_c();
      for (int c = 0; c < N_C_TILES; c++) void'(env.push(mk_zero(c)));
    endfunction

    // A comparison with the model means something only where the model knows the word.
    function void require_known(int tile, string what);
      for (int r = 0; r < ROWS; r++) begin
        row_data_t known;
        void'(env.model.get_row_mask(tile, r, known));
        require(known == '1, $sformatf("%s: the model does not know row %0d of tile %0d", what, r,
                                       tile));
      end
    endfunction

    function void require_c_known(int c, string what);
      require_known(N_IN_TILES + c, what);
    endfunction

    // Fills the random regions and their margins, so every random LOAD reads known bytes
    function void fill_random_area();
      for (
          addr_t a = RANDOM_AREA - 64'h1000;
          a < RANDOM_AREA + RANDOM_REGIONS * REGION_SIZE + 64'h1000;
          a += ROW_BYTES
      ) begin
        env.mem_write(a, rand_row());
      end
    endfunction

    function addr_t rand_stride();
      case ($urandom_range(
          9, 0
      ))
        0: return 64'd0;
        1: return 64'd32;
        2: return 64'd128;
        3: return -64'sd64;
        4: return 64'd192;
        default: return 64'd64;
      endcase
    endfunction

    function addr_t rand_base();
      return RANDOM_AREA + addr_t'($urandom_range(RANDOM_REGIONS - 1, 0)) * REGION_SIZE +
          addr_t'($urandom_range(3, 0) * ROW_BYTES);
    endfunction

    function fmt_e rand_fmt(bit int_only, bit int8_only);
      if (int8_only) return FMT_INT8;
      if (int_only) return $urandom_range(1, 0) ? FMT_INT8 : FMT_INT4;
      return ALL_FMTS[$urandom_range(3, 0)];
    endfunction

    // Random MMA on any C and input tiles. The draws keep the order of the mk_mma
    // arguments, so the streams of fixed seeds stay as they were.
    function uop_t rand_mma(bit int8_only);
      int   c = $urandom_range(3, 0);
      int   a = $urandom_range(7, 0);
      int   b = $urandom_range(7, 0);
      fmt_e fmt = rand_fmt(1'b1, int8_only);
      bit   a_signed = 1'($urandom);
      bit   b_signed = 1'($urandom);
      return mk_mma(c, a, b, fmt, a_signed, b_signed);
    endfunction

    // One random micro-op of a mixed stream
    function uop_t rand_op(bit int8_only, bit all_ops);
      int pick = $urandom_range(99, 0);
      int row = ($urandom_range(3, 0) == 0) ? $urandom_range(15, 0) : 0;
      if (!all_ops) begin
        if (pick < 50) return rand_mma(int8_only);
        if (pick < 80) return mk_load($urandom_range(7, 0), rand_base(), rand_stride());
        return mk_store(8 + $urandom_range(3, 0), rand_base(), rand_stride());
      end
      if (pick < 40) begin
        return rand_mma(int8_only);
      end else if (pick < 60) begin
        return mk_load($urandom_range(11, 0), rand_base(), rand_stride(), row);
      end else if (pick < 75) begin
        return mk_store($urandom_range(11, 0), rand_base(), rand_stride(), row);
      end else if (pick < 82) begin
        return mk_zero($urandom_range(3, 0));
      end else if (pick < 94) begin
        return mk_readc($urandom_range(3, 0), $urandom_range(15, 0));
      end else if (pick < 97) begin
        return mk_csrr(csr_addr_t'($urandom_range(6, 0)));
      end else if (pick < 98) begin
        return uop_blank(OP_RSVD);
      end
      return mk_load(12 + $urandom_range(3, 0), rand_base());
    endfunction

    // Waits until every op is done, then waits a few more cycles
    task settle();
      env.wait_quiet();
      env.wait_cycles(4);
    endtask

    function void require(bit condition, string message);
      if (!condition) fail(message);
    endfunction

    // Gate probe over the steps since the last clear of its counts. With gating off no cell
    // may gate, and every run must clock some cell.
    function void check_gates(string label, bit gate);
      env.gate.check(label, env.cycle);
      require(env.gate.cell_steps > env.gate.closed_total, $sformatf(
              "%s: no accumulator clock ran in %0d cell steps", label, env.gate.cell_steps));
      if (!gate) begin
        require(env.gate.closed_total == 0 && env.gate.expected_total == 0, $sformatf(
                "%s: %0d cell steps gated with gating off", label, env.gate.closed_total));
      end
    endfunction

    function void require_compared(int rows);
      require(
          env.sb.compared_rows >= rows, $sformatf(
          "only %0d memory rows were compared, at least %0d expected", env.sb.compared_rows, rows));
    endfunction

    // At least one trap and one flush of the core's own, not only the flushes after traps
    function void require_traps_and_flushes();
      $display("traps %0d, flushes %0d, re-sent ops %0d", env.trap_cycles.size(), env.core.flushes,
               env.core.resent);
      require(env.trap_cycles.size() > 0, "no trap happened");
      require(env.core.flushes > env.core.trap_flushes, "no random flush happened");
    endfunction
  endclass

  // SMOKE
  class smoke_int8_test extends mxu_tb_base_test;
    function new(mxu_tb_env env);
      super.new(env, "smoke_int8");
    endfunction

    task body();
      env.load_random_tile(0, tile_image(0));
      env.load_random_tile(1, tile_image(1));
      env.load_random_tile(8, tile_image(8));
      void'(env.push(mk_mma(0, 0, 1, FMT_INT8, 1, 1)));
      void'(env.push(mk_store(8, RESULT_AREA)));
      settle();
      env.sb.compare_memory();
      require_compared(16);
    endtask
  endclass

  // RANDOM STREAMS
  class rand_stream_test extends mxu_tb_base_test;
    int ops;
    bit int8_only;
    bit all_ops;

    function new(mxu_tb_env env, string name, int ops, bit int8_only, bit all_ops);
      super.new(env, name);
      this.ops       = ops;
      this.int8_only = int8_only;
      this.all_ops   = all_ops;
    endfunction

    task body();
      env.cfg.gap_pct       = 20;
      env.cfg.req_ready_pct = 70;
      fill_random_area();
      preload_all();
      for (int n = 0; n < ops; n++) void'(env.push(rand_op(int8_only, all_ops)));
      settle();
    endtask
  endclass

  // RESET IN MID-TRAFFIC
  class reset_mid_test extends mxu_tb_base_test;
    function new(mxu_tb_env env);
      super.new(env, "reset_mid");
    endfunction

    task body();
      bit hit = 1'b0;
      int start;
      int first;
      int first_issue;

      env.cfg.req_ready_pct = 80;
      fill_random_area();
      preload_all();
      settle();

      // Chains on C0 beside slow stores of C1 and loads behind them
      env.cfg.req_ready_pct = 40;
      for (int n = 0; n < 40; n++) begin
        void'(env.push(mk_mma(0, n % 8, (n + 3) % 8, FMT_INT8)));
        void'(env.push(mk_mma(0, (n + 1) % 8, (n + 2) % 8, FMT_INT8)));
        void'(env.push(mk_store(9, RESULT_AREA + addr_t'(n * 1024))));
        void'(env.push(mk_load(4 + n % 4, rand_base())));
      end
      start = env.cycle;
      while (!hit && env.cycle - start < 4000) begin
        env.wait_cycles(1);
        hit = env.lsu.open_q.size() > 0 && env.cycle - env.sb.last_mma_issue < DRAIN_BEAT0;
        if (hit) begin
          hit = 1'b0;
          foreach (env.sb.mem_q[n]) begin
            if (env.sb.mem_q[n].u.op == OP_STORE && env.sb.mem_q[n].next_row > 0 &&
                env.sb.mem_q[n].next_row < ROWS) begin
              hit = 1'b1;
            end
          end
        end
      end
      require(hit,
              "no cycle with requests outstanding, a chain in the array and a store half sent");
      env.cfg.req_ready_pct = 80;

      // Old responses keep i_mem_idle low for a while after reset
      env.lsu.hold_until = env.cycle + 40;
      env.reset_left = 3;
      while (env.rst_n || env.reset_end_cycle >= 0) env.wait_cycles(1);
      env.load_random_tile(2, tile_image(2));
      first = env.core.numbers - 1;
      env.load_random_tile(3, tile_image(3));
      env.load_random_tile(9, tile_image(9));
      void'(env.push(mk_mma(1, 2, 3, FMT_INT8, 1, 0)));
      void'(env.push(mk_readc(1, 5)));
      void'(env.push(mk_store(9, RESULT_AREA + 64'h10_0000)));
      void'(env.push(mk_csrr(CSR_ID)));
      env.wait_cycles(1);
      require(env.core.valid && !env.rst_n, "no op offered during reset");
      env.wait_issue(first, first_issue);
      require(env.accept_of.exists(first) && env.accept_of[first] == env.reset_end_cycle,
              "first op after reset not taken in the first cycle after it");
      settle();
    endtask
  endclass

  // LATENCY
  class latency_22_test extends mxu_tb_base_test;
    function new(mxu_tb_env env);
      super.new(env, "latency_22");
    endfunction

    // Issue of the reader op behind an MMA, the reader offered so that it is accepted
    // offset cycles after the MMA issued (or at once when offset is negative)
    task measure(fmt_e fmt, bit readc, int offset);
      int mma;
      int reader;
      int mma_cycle;
      int reader_cycle;
      uop_t u = readc ? mk_readc(
          0, 15
      ) : mk_store(
          8, RESULT_AREA + addr_t'($urandom_range(63, 0)) * 64'h400
      );
      mma = env.push(mk_mma(0, 0, 1, fmt, 1'($urandom), 1'($urandom)));
      if (offset < 0) begin
        reader = env.push(u);
        env.wait_issue(mma, mma_cycle);
      end else begin
        env.wait_issue(mma, mma_cycle);
        while (env.cycle < mma_cycle + offset - 2) env.wait_cycles(1);
        reader = env.push(u);
      end
      env.wait_issue(reader, reader_cycle);
      $display("latency %s %s offset %0d: MMA issue %0d, reader issue %0d", fmt.name(),
               readc ? "READC" : "STORE", offset, mma_cycle, reader_cycle);
      require(reader_cycle - mma_cycle == MMA_TO_C_READABLE, $sformatf(
              "%s %s issued %0d cycles after the MMA, expected %0d",
              fmt.name(),
              readc ? "READC" : "STORE",
              reader_cycle - mma_cycle,
              MMA_TO_C_READABLE
              ));
      settle();
    endtask

    task body();
      int zero;
      int zero_issue;
      int queue_latency;

      preload_all();
      settle();

      // Queue latency of an op offered to an empty unit, to time the late offers
      zero = env.push(mk_zero(3));
      env.wait_issue(zero, zero_issue);
      queue_latency = zero_issue - env.accept_of[zero];
      $display("accept to issue on an empty queue: %0d cycles", queue_latency);
      settle();

      foreach (ALL_FMTS[f]) begin
        measure(ALL_FMTS[f], 1'b0, -1);
        measure(ALL_FMTS[f], 1'b1, -1);
        measure(ALL_FMTS[f], 1'b0, MMA_TO_C_READABLE - queue_latency);
        measure(ALL_FMTS[f], 1'b1, MMA_TO_C_READABLE - queue_latency);
      end
    endtask
  endclass

  // ARRAY BUSY OVER A RANDOM MMA MIX
  class busy_97_test extends mxu_tb_base_test;
    function new(mxu_tb_env env);
      super.new(env, "busy_97");
    endfunction

    task body();
      int   c = 0;
      int   first;
      int   same_c = 0;
      int   chained = 0;
      uop_t last;
      real  busy;
      preload_all(N_IN_TILES);
      zero_all_c();
      settle();
      first = env.sb.mma_issues.size();
      for (int n = 0; n < 512; n++) begin
        uop_t u;
        if ($urandom_range(99, 0) >= 60) c = $urandom_range(3, 0);
        u = mk_mma(
                c,
                $urandom_range(
                    7, 0
                ),
                $urandom_range(
                    7, 0
                ),
                ALL_FMTS[$urandom_range(
                    3, 0
                )],
                1'($urandom),
                1'($urandom));
        void'(env.push(u));

        // C hazards of the mix, counted to show that both kinds occur
        if (n > 0 && u.c_tile == last.c_tile) begin
          same_c++;
          if (u.fmt == last.fmt && (u.fmt == FMT_INT8 || u.fmt == FMT_INT4)) chained++;
        end
        last = u;
      end
      settle();
      busy = array_busy(first);
      figure("array busy", busy, "%");
      $display("MMAs on the C of the previous MMA: %0d of 511, of which %0d continue an INT chain",
               same_c, chained);
      require(env.sb.mma_issues.size() - first == 512, "not every MMA issued");
      require(same_c >= 200 && 511 - same_c >= 100 && chained >= 20, $sformatf(
              "mix of %0d dependent and %0d independent MMAs, %0d chained",
              same_c, 511 - same_c, chained));
      require(busy >= 97.0, $sformatf("array busy %0.2f%% is below 97%%", busy));
    endtask
  endclass

  // BACK-TO-BACK MMAS ON ONE C
  class b2b_same_c_test extends mxu_tb_base_test;
    function new(mxu_tb_env env);
      super.new(env, "b2b_same_c");
    endfunction

    task body();
      int first;
      preload_all(N_IN_TILES);
      zero_all_c();
      settle();
      first = env.sb.mma_issues.size();
      foreach (ALL_FMTS[f]) begin
        foreach (ALL_FMTS[g]) begin
          void'(env.push(
              mk_mma(
                  2,
                  $urandom_range(
                      7, 0
                  ),
                  $urandom_range(
                      7, 0
                  ),
                  ALL_FMTS[f],
                  1'($urandom),
                  1'($urandom))
          ));
          void'(env.push(
              mk_mma(
                  2,
                  $urandom_range(
                      7, 0
                  ),
                  $urandom_range(
                      7, 0
                  ),
                  ALL_FMTS[g],
                  1'($urandom),
                  1'($urandom))
          ));
        end
      end
      settle();
      require(env.sb.mma_issues.size() - first == 32, "not every MMA issued");
      for (int n = first + 1; n < env.sb.mma_issues.size(); n++) begin
        int gap = env.sb.mma_issues[n] - env.sb.mma_issues[n-1];
        require(gap == STEPS, $sformatf(
                "MMA %0d issued %0d cycles after the one before", n - first, gap));
      end
    endtask
  endclass

  // DOUBLE-BUFFERED LOAD AND COMPUTE
  class dbuf_stream_test extends mxu_tb_base_test;
    function new(mxu_tb_env env);
      super.new(env, "dbuf_stream");
    endfunction

    task body();
      int loops = 32;
      int first;
      int first_req;
      int reads;
      addr_t stream = 64'h4000_0000;
      for (int n = 0; n <= loops; n++) begin
        for (int r = 0; r < ROWS; r++) begin
          env.mem_write(stream + addr_t'(n * 1024 + r * ROW_BYTES), rand_row());
        end
      end
      env.load_random_tile(2, tile_image(2));
      zero_all_c();
      void'(env.push(mk_load(0, stream)));
      settle();

      first     = env.sb.mma_issues.size();
      first_req = env.cycle;
      reads     = env.lsu.reads;
      for (int n = 0; n < loops; n++) begin
        void'(env.push(mk_load((n + 1) % 2, stream + addr_t'((n + 1) * 1024))));
        void'(env.push(mk_mma(n % 4, n % 2, 2, FMT_INT8, 1'($urandom), 1'($urandom))));
      end
      settle();
      figure("array busy", array_busy(first), "%");
      figure("port bandwidth",
             real'((env.lsu.reads - reads) * ROW_BYTES) /
                                   real'(env.lsu.last_read_rsp_cycle - first_req),
             "B/cycle");
      require(env.sb.mma_issues.size() - first == loops, "not every MMA issued");
    endtask
  endclass

  // LOAD BANDWIDTH
  class load_bw_test extends mxu_tb_base_test;
    function new(mxu_tb_env env);
      super.new(env, "load_bw");
    endfunction

    task body();
      int loads = 64;
      int reads;
      int first_req;
      real bandwidth;
      addr_t stream = 64'h5000_0000;
      for (int n = 0; n < loads * ROWS; n++)
        env.mem_write(stream + addr_t'(n * ROW_BYTES), rand_row());
      settle();
      env.cfg.lat_shape      = LAT_UNIFORM;
      env.cfg.lat_min        = 4;
      env.cfg.lat_max        = 30;
      env.cfg.reorder_window = N_TAGS;
      env.cfg.req_ready_pct  = 100;
      env.lsu.latency_count.delete();
      reads = env.lsu.reads;
      env.lsu.first_read_cycle = -1;
      for (int n = 0; n < loads; n++) begin
        void'(env.push(mk_load(n % N_TILES, stream + addr_t'(n * ROWS * ROW_BYTES))));
      end
      settle();
      first_req = env.lsu.first_read_cycle;
      bandwidth = real'((env.lsu.reads - reads) * ROW_BYTES) /
          real'(env.lsu.last_read_rsp_cycle - first_req + 1);
      figure("load bandwidth", bandwidth, "B/cycle");
      $display("most requests outstanding: %0d", env.lsu.max_open);
      require(env.lsu.reads - reads == loads * ROWS, "not every row was read");
      require(bandwidth >= 60.0, $sformatf("load bandwidth %0.2f B/cycle is below 60", bandwidth));
      check_latency(loads * ROWS);
    endtask

    // The figure holds only if every latency from 4 to 30 was drawn and nothing else
    function void check_latency(int requests);
      int  total = 0;
      real mean = 0.0;
      foreach (env.lsu.latency_count[latency]) begin
        total += env.lsu.latency_count[latency];
        mean += real'(latency * env.lsu.latency_count[latency]);
        require(latency >= 4 && latency <= 30, $sformatf("LSU latency %0d drawn", latency));
      end
      for (int latency = 4; latency <= 30; latency++) begin
        require(env.lsu.latency_count.exists(latency), $sformatf(
                "LSU latency %0d never drawn", latency));
      end
      mean = (total > 0) ? mean / real'(total) : 0.0;
      figure("mean LSU latency", mean, "cycles");
      require(total == requests, $sformatf("%0d latencies for %0d requests", total, requests));
      require(mean > 16.0 && mean < 18.0, $sformatf("mean LSU latency %0.2f, expected near 17", mean));
    endfunction
  endclass

  // INTEGER CORNERS
  class int_corners_test extends mxu_tb_base_test;
    function new(mxu_tb_env env);
      super.new(env, "int_corners");
    endfunction

    function void fill_tile(int tile, logic [7:0] value);
      row_data_t rows[ROWS];
      foreach (rows[r]) rows[r] = {ROW_BYTES{value}};
      env.load_tile(tile, tile_image(tile), rows);
    endfunction

    function void read_all(int c);
      for (int r = 0; r < ROWS; r++) void'(env.push(mk_readc(c, r)));
    endfunction

    // Zero first K-slice after a non-zero op, every format, returns the issue gaps
    task gating_run(bit gate, output int gaps[$]);
      int numbers[$];
      env.gate.clear();
      void'(env.push(mk_csrw(CSR_CFG, csr_data_t'(gate))));
      void'(env.push(mk_csrr(CSR_CFG)));
      zero_all_c();
      foreach (ALL_FMTS[f]) begin
        numbers.push_back(env.push(mk_mma(0, 6, 7, ALL_FMTS[f], 1, 1)));
        numbers.push_back(env.push(mk_mma(1, 5, 7, ALL_FMTS[f], 1, 1)));
        numbers.push_back(env.push(mk_mma(1, 5, 7, ALL_FMTS[f], 1, 0)));
      end
      for (int c = 0; c < 2; c++) read_all(c);
      settle();
      check_gates($sformatf("gating %0d", gate), gate);
      gaps.delete();
      foreach (numbers[n]) begin
        if (n > 0) gaps.push_back(env.issue_of[numbers[n]] - env.issue_of[numbers[n-1]]);
      end
    endtask

    task body();
      int gaps_off[$];
      int gaps_on[$];
      row_data_t rows[ROWS];

      env.gate.enabled = 1'b1;

      // -128 x -128 across all K, signed and unsigned
      fill_tile(0, 8'h80);
      fill_tile(1, 8'h80);
      fill_tile(2, 8'h88);
      zero_all_c();
      void'(env.push(mk_mma(0, 0, 1, FMT_INT8, 1, 1)));
      void'(env.push(mk_mma(1, 0, 1, FMT_INT8, 1, 0)));
      void'(env.push(mk_mma(2, 0, 1, FMT_INT8, 0, 1)));
      void'(env.push(mk_mma(3, 0, 1, FMT_INT8, 0, 0)));
      for (int c = 0; c < N_C_TILES; c++) read_all(c);
      zero_all_c();
      void'(env.push(mk_mma(0, 2, 2, FMT_INT4, 1, 1)));
      void'(env.push(mk_mma(1, 2, 2, FMT_INT4, 1, 0)));
      void'(env.push(mk_mma(2, 0, 1, FMT_INT8, 1, 1)));
      void'(env.push(mk_mma(2, 0, 1, FMT_INT8, 1, 1)));
      for (int c = 0; c < 3; c++) read_all(c);
      settle();

      // mixed-sign INT4 and a format switch in the middle of a chain
      env.load_random_tile(3, tile_image(3));
      env.load_random_tile(4, tile_image(4));
      zero_all_c();
      void'(env.push(mk_mma(2, 3, 4, FMT_INT4, 1, 0)));
      void'(env.push(mk_mma(2, 4, 3, FMT_INT4, 0, 1)));
      void'(env.push(mk_mma(3, 3, 4, FMT_INT8, 1, 1)));
      void'(env.push(mk_mma(3, 3, 4, FMT_INT8, 0, 1)));
      void'(env.push(mk_mma(3, 4, 3, FMT_INT4, 1, 0)));
      void'(env.push(mk_mma(3, 3, 3, FMT_INT4, 1, 1)));
      void'(env.push(mk_mma(3, 4, 4, FMT_INT8, 1, 0)));
      void'(env.push(mk_mma(3, 3, 4, FMT_INT8, 0, 0)));
      read_all(2);
      read_all(3);
      settle();

      // Zero first K-slice after a non-zero op, gating off and on
      foreach (rows[r]) begin
        rows[r] = rand_row();
        rows[r][31:0] = '0;
      end
      env.load_tile(5, tile_image(5), rows);
      foreach (rows[r]) rows[r] = rand_row() | {ROW_BYTES{8'h11}};
      env.load_tile(6, tile_image(6), rows);
      env.load_random_tile(7, tile_image(7));
      settle();
      gating_run(1'b0, gaps_off);
      gating_run(1'b1, gaps_on);
      require(gaps_off == gaps_on, "issue timing differs with clock gating on");

      // LOAD into a C tile under READC and STORE of the other C tiles
      void'(env.push(mk_csrw(CSR_CFG, '0)));
      for (int n = 0; n < 4; n++) begin
        int c = n % N_C_TILES;
        int other = (n + 1) % N_C_TILES;
        env.load_random_tile(8 + c, tile_image(8 + c));
        for (int r = 0; r < ROWS; r += 3) void'(env.push(mk_readc(other, r)));
        void'(env.push(mk_store(8 + (n + 2) % N_C_TILES, RESULT_AREA + addr_t'(n * 1024))));
        void'(env.push(mk_readc(other, 15)));
      end
      settle();
    endtask
  endclass

  // FAULTS
  virtual class fault_test extends mxu_tb_base_test;
    function new(mxu_tb_env env, string name);
      super.new(env, name);
    endfunction

    function addr_t row_address(int tile, int row);
      return tile_image(tile) + addr_t'(row * ROW_BYTES);
    endfunction

    function void check_registers();
      void'(env.push(mk_csrr(CSR_RESTART)));
      void'(env.push(mk_csrr(CSR_FAULT_INFO)));
      void'(env.push(mk_csrr(CSR_STATUS)));
    endfunction

    function void require_traps(int traps);
      require(env.trap_cycles.size() == traps, $sformatf(
              "%0d traps, expected %0d", env.trap_cycles.size(), traps));
    endfunction

    // Fault on one row of a LOAD with a dependent MMA and an unrelated STORE and LOAD queued
    task fault_one_row(int row);
      preload_all();
      zero_all_c();
      settle();
      env.lsu.add_fault(row_address(0, row), 4'd5);
      env.load_random_tile(0, tile_image(0));
      void'(env.push(mk_mma(1, 0, 1, FMT_INT8)));
      void'(env.push(mk_store(9, RESULT_AREA)));
      void'(env.push(mk_load(4, tile_image(3))));
      void'(env.push(mk_mma(2, 4, 0, FMT_INT4)));
      settle();
      check_registers();
      settle();
      require_traps(1);
    endtask
  endclass

  class fault_row_test extends fault_test;
    int row;

    function new(mxu_tb_env env, string name, int row);
      super.new(env, name);
      this.row = row;
    endfunction

    task body();
      fault_one_row(row);
    endtask
  endclass

  // Two loads fault, the younger fault arrives last
  class fault_two_test extends fault_test;
    function new(mxu_tb_env env);
      super.new(env, "fault_two");
    endfunction

    task body();
      preload_all();
      settle();
      env.lsu.add_fault(row_address(2, 12), 4'd2);
      env.lsu.latency_once[row_address(2, 12)] = 20;
      env.lsu.add_fault(row_address(3, 6), 4'd9);
      env.lsu.latency_once[row_address(3, 6)] = 90;
      env.load_random_tile(2, tile_image(2));
      env.load_random_tile(3, tile_image(3));
      void'(env.push(mk_mma(0, 2, 3, FMT_INT8)));
      void'(env.push(mk_store(8, RESULT_AREA)));
      settle();
      check_registers();
      settle();
      require_traps(1);
      require(env.sb.fault_dones == 2, $sformatf("%0d faulted ops, expected 2", env.sb.fault_dones
              ));
    endtask
  endclass

  // READC and ZERO pass a faulting LOAD and are not replayed
  class fault_pass_readc_test extends fault_test;
    function new(mxu_tb_env env);
      super.new(env, "fault_pass_readc");
    endfunction

    task body();
      int readc;
      int zero;
      int readc_cycle;
      int zero_cycle;
      preload_all();
      settle();
      env.lsu.add_fault(row_address(0, 7), 4'd3);
      env.lsu.latency_once[row_address(0, 7)] = 80;
      env.load_random_tile(0, tile_image(0));
      readc = env.push(mk_readc(0, 4));
      zero  = env.push(mk_zero(0));
      void'(env.push(mk_readc(0, 4)));
      void'(env.push(mk_mma(0, 0, 1, FMT_INT8)));
      void'(env.push(mk_readc(0, 9)));
      env.wait_issue(readc, readc_cycle);
      env.wait_issue(zero, zero_cycle);
      settle();
      require_traps(1);
      require(readc_cycle < zero_cycle && zero_cycle < env.trap_cycles[0],
              "READC and ZERO did not pass the faulting LOAD");
      require(env.sb.results == 3, $sformatf("%0d results, expected 3", env.sb.results));
    endtask
  endclass

  // After a trap, unrelated memory ops start at row 0 and the replay at its restart row
  class fault_restart_row_test extends fault_test;
    function new(mxu_tb_env env);
      super.new(env, "fault_restart_row");
    endfunction

    task body();
      preload_all();
      settle();
      env.lsu.add_fault(row_address(3, 15), 4'd7);
      env.load_random_tile(3, tile_image(3));
      void'(env.push(mk_store(5, RESULT_AREA)));
      void'(env.push(mk_load(6, tile_image(1))));
      void'(env.push(mk_mma(1, 3, 6, FMT_INT8)));
      void'(env.push(mk_store(9, RESULT_AREA + 64'h400)));
      settle();
      check_registers();
      settle();
      require_traps(1);
    endtask
  endclass

  // Flush in the cycle of an offered op, with the queue full and with it empty
  class flush_offer_test extends fault_test;
    function new(mxu_tb_env env);
      super.new(env, "flush_offer");
    endfunction

    task body();
      int hits = 0;
      preload_all();
      zero_all_c();
      settle();
      for (int round = 0; round < 6; round++) begin
        for (int n = 0; n < 12; n++) begin
          void'(env.push(mk_mma(n % 4, n % 8, (n + round) % 8, FMT_INT8)));
          void'(env.push(mk_readc(n % 4, n)));
        end
        env.wait_cycles(round < 3 ? 40 : 2);
        while (!env.core.valid) env.wait_cycles(1);
        env.core.flush_at = env.cycle + 1;
        env.wait_cycles(1);
        if (env.core.flush && env.core.valid) hits++;
        settle();
      end
      require(hits == 6, $sformatf("only %0d of 6 flushes met an offered op", hits));
      require(env.core.resent > 0, "no op was re-sent");
    endtask
  endclass

  // Flush in the cycle of a fault response, and random flushes before the trap
  class flush_fault_test extends fault_test;
    function new(mxu_tb_env env);
      super.new(env, "flush_fault");
    endfunction

    task body();
      preload_all();
      zero_all_c();
      settle();
      env.cfg.flush_on_fault = 1'b1;
      env.lsu.add_fault(row_address(1, 2), 4'd4);
      env.lsu.latency_once[row_address(1, 2)] = 6;
      env.load_random_tile(1, tile_image(1));
      env.lsu.latency_once[row_address(4, 9)] = 70;
      env.load_random_tile(4, tile_image(4));
      for (int n = 0; n < 6; n++) begin
        void'(env.push(mk_mma(n % 4, 1, 4, FMT_INT8)));
        void'(env.push(mk_zero(3)));
      end
      settle();

      // flush after the fault response, before the trap
      env.cfg.flush_on_fault = 1'b0;
      env.lsu.add_fault(row_address(5, 0), 4'd6);
      env.lsu.latency_once[row_address(5, 0)] = 5;
      env.load_random_tile(5, tile_image(5));
      env.lsu.latency_once[row_address(6, 12)] = 80;
      env.load_random_tile(6, tile_image(6));
      void'(env.push(mk_mma(0, 5, 6, FMT_INT8)));
      void'(env.push(mk_mma(1, 5, 5, FMT_INT8)));
      void'(env.push(mk_readc(1, 3)));
      while (env.sb.freeze_cycle < 0) env.wait_cycles(1);
      env.wait_cycles(10);
      require(env.sb.mem_q.size() > 0, "the trap came before the early flush");
      env.core.flush_at = env.cycle + 1;
      settle();
      check_registers();
      settle();
      require_traps(2);
      require(env.flush_cycles.size() >= 4, "too few flushes");
    endtask
  endclass

  // Flush in the issue-decision cycle and in the issue cycle of a STORE
  class flush_issue_test extends fault_test;
    function new(mxu_tb_env env);
      super.new(env, "flush_issue");
    endfunction

    task body();
      preload_all();
      zero_all_c();
      settle();
      for (int offset = MMA_TO_C_READABLE - 3; offset <= MMA_TO_C_READABLE; offset++) begin
        int mma;
        int mma_cycle;
        int store;
        mma   = env.push(mk_mma(0, 1, 2, FMT_INT8));
        store = env.push(mk_store(8, RESULT_AREA + addr_t'(offset * 1024)));
        void'(env.push(mk_readc(0, 1)));
        env.wait_issue(mma, mma_cycle);
        while (env.cycle < mma_cycle + offset - 2) env.wait_cycles(1);
        env.core.flush_at = mma_cycle + offset;
        settle();
        require(env.issue_of.exists(store), "STORE never issued");

        // The STORE would issue in t+22, so it survives only a flush in that very cycle.
        if (offset == MMA_TO_C_READABLE) begin
          require(env.issue_of[store] == mma_cycle + MMA_TO_C_READABLE, $sformatf(
                  "STORE issued at t+%0d around a flush in t+22", env.issue_of[store] - mma_cycle));
        end else begin
          require(env.issue_of[store] > mma_cycle + offset, $sformatf(
                  "STORE issued at t+%0d after a flush in t+%0d",
                  env.issue_of[store] - mma_cycle,
                  offset
                  ));
        end
      end
    endtask
  endclass

  // Random faults and flushes
  class fault_soak_test extends mxu_tb_base_test;
    function new(mxu_tb_env env);
      super.new(env, "fault_soak");
    endfunction

    task body();
      fill_random_area();
      preload_all();
      settle();
      env.cfg.fault_per_mille = 15;
      env.cfg.flush_per_mille = 8;
      env.cfg.gap_pct = 15;
      env.cfg.req_ready_pct = 75;
      for (int n = 0; n < 400; n++) void'(env.push(rand_op(1'b0, 1'b1)));
      settle();
      require_traps_and_flushes();
    endtask
  endclass

  // Overlapping STORE rows
  class store_overlap_test extends fault_test;
    function new(mxu_tb_env env);
      super.new(env, "store_overlap");
    endfunction

    task body();
      preload_all();
      settle();
      env.cfg.lat_min = 4;
      env.cfg.lat_max = 40;
      for (int n = 0; n < 6; n++) begin
        void'(env.push(mk_store(n, RESULT_AREA + addr_t'(n * 64'h1000), 0)));
        void'(env.push(mk_store(n + 6, RESULT_AREA + addr_t'(n * 64'h1000 + 64'h800), 32)));
      end
      settle();

      // restart of a stride-32 STORE
      env.lsu.add_fault(RESULT_AREA + 64'h10_0000 + 9 * 32, 4'd1);
      void'(env.push(mk_store(7, RESULT_AREA + 64'h10_0000, 32)));
      void'(env.push(mk_store(10, RESULT_AREA + 64'h10_0000 + 64'h40, 0)));
      settle();
      env.sb.compare_memory();
      require_compared(100);
      require_traps(1);
    endtask
  endclass

endpackage
