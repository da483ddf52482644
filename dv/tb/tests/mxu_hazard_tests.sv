// Top-level tests of issue hazards at queue edges, drain ends, fault responses and memory stalls.
package mxu_tb_hazard_tests_pkg;
  import mxu_pkg::*;
  import mxu_ref_pkg::*;
  import mxu_tb_pkg::*;
  import mxu_tb_tests_pkg::*;
  import mxu_tb_fp_tests_pkg::*;
  import mxu_tb_meet_tests_pkg::*;
  import mxu_tb_crand_tests_pkg::*;

  localparam addr_t HAZARD_RESULT_AREA = 64'hA000_0000;  // STORE targets, 4 KiB apart
  localparam int FULL = QUEUE_MICRO_OPS;
  localparam int STALL = 3000;  // cycles of a held LSU port
  localparam int LONG = 5000;  // latency of one held response
  localparam op_e HAZARD_KINDS[8] = '{
      OP_MMA, OP_LOAD, OP_STORE, OP_ZERO, OP_READC, OP_CSRR, OP_CSRW, OP_RSVD
  };

  // SHARED
  virtual class hazard_test extends meet_test;
    mxu_tb_rules rules;
    int queue_latency;  // accept to issue on an idle unit
    int areas;

    function new(mxu_tb_env env, string name);
      super.new(env, name);
      rules = env.rules;
    endfunction

    // Monitors on, every tile loaded, every C zeroed and the idle issue latency measured
    task prepare();
      int zero;
      int zero_issue;
      start();
      rules.self_check();
      preload_all();
      zero_all_c();
      settle();
      zero = env.push(mk_zero(3));
      env.wait_issue(zero, zero_issue);
      queue_latency = zero_issue - env.accept_of[zero];
      $display("accept to issue on an idle unit: %0d cycles", queue_latency);
      settle();
    endtask

    function addr_t fresh_image(bit fp = 1'b0, bit accumulator = 1'b0);
      addr_t base;
      base = next_image();
      for (int r = 0; r < ROWS; r++) begin
        row_data_t d;
        if (!fp) d = rand_row();
        else if (accumulator) d = fp32_row();
        else d = fp_row(0);
        env.mem_write(base + addr_t'(r * ROW_BYTES), d);
      end
      return base;
    endfunction

    function addr_t result_area();
      areas++;
      return HAZARD_RESULT_AREA + addr_t'(areas) * 64'h1000;
    endfunction

    function void fp_tiles();
      env.load_tile(2, next_image(), fp_image(1'b0));
      env.load_tile(3, next_image(), fp_image(1'b0));
      env.load_tile(N_IN_TILES + 1, next_image(), fp_image(1'b1));
    endfunction

    function tile_rows_t fp_image(bit accumulator);
      tile_rows_t rows;
      foreach (rows[r]) rows[r] = accumulator ? fp32_row() : fp_row(0);
      return rows;
    endfunction

    // Rows of a memory op at this latency, one row apart
    function void latency_of(addr_t base, int row, int latency);
      env.lsu.latency_once[base+addr_t'(row*ROW_BYTES)] = latency;
    endfunction

    function mxu_tb_op in_flight(int number);
      foreach (env.sb.mem_q[n]) begin
        if (env.sb.mem_q[n].number == number) return env.sb.mem_q[n];
      end
      return null;
    endfunction

    // Moves the response to a request at this address so that it comes in the given cycle
    function bit place_response(addr_t a, int cycle);
      foreach (env.lsu.open_q[n]) begin
        if (env.lsu.open_q[n].addr == a) begin
          env.lsu.open_q[n].due = cycle;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function void read_rows(int c);
      void'(env.push(mk_readc(c, 0)));
      void'(env.push(mk_readc(c, 1)));
      void'(env.push(mk_readc(c, ROWS - 2)));
      void'(env.push(mk_readc(c, ROWS - 1)));
    endfunction
  endclass

  // QUEUE EDGES
  // Two ops on one set of tiles, the second accepted from one cycle before to two cycles
  // after the first issues from an idle unit. Then a full queue whose head is released
  // in a sweep of cycles around the offer of the op that fills it.
  class hazard_queue_edge_test extends hazard_test;
    int offsets[int];  // pairs by accept of the second op against the issue of the first

    function new(mxu_tb_env env);
      super.new(env, "hazard_queue_edge");
    endfunction

    // Each kind on C0, tile 0 and tile 1, or on C0 alone when on_c is set
    function uop_t op_on(op_e kind, bit on_c);
      case (kind)
        OP_MMA: return mk_mma(0, 0, 1, on_c ? FMT_INT4 : FMT_INT8, 1'($urandom), 1'($urandom));
        OP_LOAD: return mk_load(on_c ? N_IN_TILES : 0, fresh_image(), 64, on_c ? 8 : 0);
        OP_STORE: return mk_store(on_c ? N_IN_TILES : 0, result_area());
        OP_ZERO: return mk_zero(0);
        OP_READC: return mk_readc(0, on_c ? ROWS - 1 : 0);
        OP_CSRR: return mk_csrr(on_c ? CSR_STATUS : CSR_FFLAGS);
        OP_CSRW: begin
          if (on_c) return mk_csrw(CSR_CFG, csr_data_t'($urandom_range(1, 0)));
          return mk_csrw(CSR_FFLAGS, '0);
        end
        default: return on_c ? mk_load(13, result_area()) : uop_blank(OP_RSVD);
      endcase
    endfunction

    task pair(op_e first, op_e second, bit on_c, int offset);
      int a;
      int b;
      int wait_for = queue_latency + offset;
      a = env.push(op_on(first, on_c));
      if (wait_for > 0) env.wait_cycles(wait_for);
      b = env.push(op_on(second, on_c));
      settle();
      require(issues(a) == 1 && issues(b) == 1, $sformatf(
              "%s then %s at offset %0d: issued %0d and %0d times", first.name(), second.name(),
              offset, issues(a), issues(b)));
      if (env.accept_of.exists(b) && env.issue_of.exists(a)) begin
        offsets[env.accept_of[b]-env.issue_of[a]]++;
      end
    endtask

    function uop_t filler(int n, bit slow);
      case (n % 4)
        0: return mk_readc(2, n % ROWS);
        1: return mk_zero(3);
        2: return slow ? mk_readc(1, n % ROWS) : mk_readc(3, n % ROWS);
        default: return slow ? mk_mma(1, 2, 4, FMT_INT8) : mk_readc(2, ROWS - 1);
      endcase
    endfunction

    // The head waits for the held last row of a LOAD, and the ops behind it fill the queue.
    task full_round(int delay, bit slow);
      addr_t base;
      addr_t held;
      int load;
      int mma;
      int numbers[$];
      int waited = 0;
      base = fresh_image();
      held = base + addr_t'((ROWS - 1) * ROW_BYTES);
      row_latency(base, 0, FAST);
      env.lsu.latency_once[held] = HELD;
      load = env.push(mk_load(2, base));
      while (!waits_for(load, 1)) env.wait_cycles(1);

      mma = env.push(mk_mma(1, 2, 3, FMT_INT8));
      for (int n = 0; n < FULL + 4; n++) numbers.push_back(env.push(filler(n, slow)));
      while (env.model.queue_count() < FULL - 1 && waited < 200) begin
        env.wait_cycles(1);
        waited++;
      end
      require(env.model.queue_count() == FULL - 1, $sformatf(
              "delay %0d: the queue reached %0d ops, not %0d", delay,
              env.model.queue_count(), FULL - 1));
      require(place_response(held, env.cycle + delay), $sformatf(
              "delay %0d: the held row could not be placed", delay));
      settle();
      require(issues(mma) == 1, $sformatf("delay %0d: the head MMA issued %0d times", delay,
                                          issues(mma)));
      foreach (numbers[n]) begin
        require(issues(numbers[n]) == 1, $sformatf(
                "delay %0d: op %0d behind the head issued %0d times", delay, n,
                issues(numbers[n])));
      end
    endtask

    task body();
      prepare();
      foreach (HAZARD_KINDS[f]) begin
        foreach (HAZARD_KINDS[s]) begin
          for (int on_c = 0; on_c < 2; on_c++) begin
            for (int offset = -1; offset <= 2; offset++) begin
              pair(HAZARD_KINDS[f], HAZARD_KINDS[s], 1'(on_c), offset);
            end
          end
        end
      end
      foreach (offsets[d]) begin
        $display("pairs with the second op accepted %0d cycles after the first issued: %0d", d,
                 offsets[d]);
      end
      require(offsets.exists(0), "no op was accepted in the issue cycle of the op before it");

      for (int slow = 0; slow < 2; slow++) begin
        for (int delay = 2; delay <= 9; delay++) full_round(delay, 1'(slow));
      end
      require(rules.count("accept as the queue empties") > 0,
              "no op was accepted in the cycle the last queued op issued");
      require(rules.count("queue becomes full") > 0, "the queue never became full");
      require(rules.count("head issues from a full queue") > 0,
              "the head never issued from a full queue");
      require(rules.count("ready low with the queue full") > 0, "no offer met a full queue");
    endtask
  endclass

  // OPS AT THE END OF A DRAIN
  // An op on the C of an INT8 MMA, an E4M3 MMA or an INT4 chain, accepted from t+14 to t+23
  // of the last MMA, so that it issues before, at and after the end of the drain.
  class hazard_drain_edge_test extends hazard_test;
    int held_reads;  // READCs and STOREs that the C hazard held to t+22

    function new(mxu_tb_env env);
      super.new(env, "hazard_drain_edge");
    endfunction

    function string kind_name(int kind);
      case (kind)
        0: return "READC row 15";
        1: return "READC row 0";
        2: return "STORE";
        3: return "ZERO";
        4: return "LOAD";
        5: return "LOAD from row 15";
        6: return "MMA";
        7: return "CSRR of FFLAGS";
        8: return "CSRW of FFLAGS";
        default: return "READC of another C";
      endcase
    endfunction

    function uop_t producer_op(int producer, bit second);
      case (producer)
        0: return mk_mma(0, 0, 1, FMT_INT8, 1, 0);
        1: return mk_mma(1, 2, 3, FMT_E4M3);
        default: return second ? mk_mma(2, 5, 4, FMT_INT4, 0, 1) : mk_mma(2, 4, 5, FMT_INT4);
      endcase
    endfunction

    function uop_t op_on(int kind, int producer, int c);
      addr_t base;
      case (kind)
        0: return mk_readc(c, ROWS - 1);
        1: return mk_readc(c, 0);
        2: return mk_store(N_IN_TILES + c, result_area());
        3: return mk_zero(c);
        4, 5: begin
          base = fresh_image(producer == 1, 1'b1);
          row_latency(base, 0, FAST);
          return mk_load(N_IN_TILES + c, base, 64, (kind == 5) ? ROWS - 1 : 0);
        end
        6: return producer_op(producer, 1'b0);
        7: return mk_csrr(CSR_FFLAGS);
        8: return mk_csrw(CSR_FFLAGS, '0);
        default: return mk_readc((c + 1) % N_C_TILES, ROWS - 1);
      endcase
    endfunction

    task point(int producer, int kind, int offset);
      int c = producer;
      int last;
      int t;
      int x;
      string what = $sformatf("%s accepted at t+%0d of producer %0d", kind_name(kind), offset,
                              producer);
      last = env.push(producer_op(producer, 1'b0));
      if (producer == 2) last = env.push(producer_op(producer, 1'b1));
      env.wait_issue(last, t);
      while (env.cycle < t + offset - 2) env.wait_cycles(1);
      x = env.push(op_on(kind, producer, c));
      read_rows(c);
      settle();

      require(issues(x) == 1, $sformatf("%s: issued %0d times", what, issues(x)));
      if (kind <= 2 && env.accept_of.exists(x)) begin
        if (env.accept_of[x] + queue_latency <= t + MMA_TO_C_READABLE) begin
          require(issued_at(x) == t + MMA_TO_C_READABLE, $sformatf(
                  "%s: issued at t+%0d, the C hazard holds it to t+22 and nothing else",
                  what, issued_at(x) - t));
          held_reads++;
        end
      end
      require_known(N_IN_TILES + c, what);
    endtask

    task body();
      prepare();
      fp_tiles();
      settle();
      for (int producer = 0; producer < 3; producer++) begin
        for (int kind = 0; kind < 10; kind++) begin
          for (int offset = 14; offset <= 23; offset++) point(producer, kind, offset);
        end
      end
      $display("READCs and STOREs held to t+22: %0d", held_reads);
      require(held_reads > 0, "no READC or STORE was held by the C hazard");
      require(rules.count("CSR op behind an MMA") > 0, "no CSR op met an MMA");
    endtask
  endclass

  // WRITERS BEHIND A STORE OF THEIR TILE
  // The last row of the STORE answers late or the request port stalls, and a writer of its
  // tile waits right behind it. Readers of the tile and an MMA slot around a STORE of an
  // input tile are run beside them.
  class hazard_store_war_test extends hazard_test;
    function new(mxu_tb_env env);
      super.new(env, "hazard_store_war");
    endfunction

    task round(int kind, int lag, bit stall);
      addr_t area = result_area();
      int source;
      int store;
      int other = -1;
      mxu_tb_op s;
      string what = $sformatf("case %0d, last row %0d cycles late%s", kind, lag,
                              stall ? ", request port stalled" : "");
      for (int r = 0; r < ROWS; r++) latency_of(area, r, FAST);
      latency_of(area, ROWS - 1, FAST + lag);
      case (kind)
        0, 1, 2: source = N_IN_TILES;
        3, 4: source = 4;
        5: source = N_IN_TILES + 2;
        default: source = 6;
      endcase
      if (kind == 6) void'(env.push(mk_mma(3, 6, 7, FMT_INT8)));
      store = env.push(mk_store(source, area));
      case (kind)
        0: other = env.push(mk_mma(0, 0, 1, FMT_INT8));
        1: other = env.push(mk_zero(0));
        2: other = env.push(mk_load(N_IN_TILES, fresh_image()));
        3: other = env.push(mk_load(4, fresh_image()));
        4: other = env.push(mk_mma(1, 4, 5, FMT_INT8));
        5: other = env.push(mk_readc(2, ROWS - 1));
        default: other = env.push(mk_mma(3, 7, 6, FMT_INT8));
      endcase

      if (stall) begin
        int waited = 0;
        s = in_flight(store);
        while ((s == null || s.next_row < 4) && waited < 400) begin
          env.wait_cycles(1);
          waited++;
          s = in_flight(store);
        end
        env.cfg.req_ready_pct = 0;
        env.wait_cycles(30);
        env.cfg.req_ready_pct = 100;
      end
      settle();
      if (source >= N_IN_TILES) read_rows(source - N_IN_TILES);
      else void'(env.push(mk_store(source, result_area())));
      settle();
      require(issues(store) == 1 && issues(other) == 1, $sformatf(
              "%s: issued %0d and %0d times", what, issues(store), issues(other)));
    endtask

    task body();
      int lags[4] = '{0, 3, 10, 40};
      prepare();
      for (int kind = 0; kind < 7; kind++) begin
        foreach (lags[l]) begin
          round(kind, lags[l], 1'b0);
          round(kind, lags[l], 1'b1);
        end
      end
      require(rules.count("writer behind a STORE of its tile") > 0,
              "no writer met a STORE of its tile");
    endtask
  endclass

  // FAULT RESPONSES AT THE EDGE OF AN ISSUE
  // First a faulted LOAD or STORE whose faulting row answers last, at the shortest latency,
  // with an op of every relation to it right behind. Then a LOAD whose faulting last row is
  // placed in each cycle around the issue of an op held behind an MMA.
  class hazard_fault_edge_test extends hazard_test;
    int edge_issues;  // ops that issued in the cycle after the fault response
    int held_issues;  // ops that waited for the trap

    function new(mxu_tb_env env);
      super.new(env, "hazard_fault_edge");
    endfunction

    task memory_round(int kind, int fault_row, int lag);
      bit f_store = kind inside {1, 8, 9, 10, 11, 16};
      int f_tile;
      int seen_tiles[$];
      addr_t base;
      addr_t other_base = fresh_image();
      int f;
      int x;
      int traps = env.trap_cycles.size();
      uop_t u;
      string what = $sformatf("case %0d, row %0d faulting %0d cycles after the rest", kind,
                              fault_row, lag);

      case (kind)
        0, 12, 13, 14, 15: f_tile = 3;
        1, 11, 16: f_tile = 4;
        2, 3, 4: f_tile = 2;
        5, 6, 7: f_tile = N_IN_TILES + 1;
        default: f_tile = N_IN_TILES + 2;
      endcase
      base = f_store ? result_area() : fresh_image();
      for (int r = 0; r < ROWS; r++) latency_of(base, r, FAST);
      latency_of(base, fault_row, FAST + lag + ((fault_row == 0) ? ROWS + 4 : 0));
      env.lsu.add_fault(base + addr_t'(fault_row * ROW_BYTES), cause_t'(kind % 15 + 1));
      f = env.push(f_store ? mk_store(f_tile, base) : mk_load(f_tile, base));

      case (kind)
        0: u = mk_store(5, base);
        1: u = mk_load(6, base);
        2: u = mk_mma(0, 2, 1, FMT_INT8);
        3: u = mk_store(2, result_area());
        4: u = mk_load(2, other_base);
        5: u = mk_readc(1, ROWS - 1);
        6: u = mk_zero(1);
        7: u = mk_mma(1, 0, 1, FMT_INT8);
        8: u = mk_mma(2, 0, 1, FMT_INT8);
        9: u = mk_zero(2);
        10: u = mk_load(N_IN_TILES + 2, other_base);
        11: u = mk_load(4, other_base);
        12: u = mk_mma(3, 6, 7, FMT_INT8);
        13: u = mk_load(7, other_base);
        14: u = mk_readc(3, 2);
        15: u = mk_csrr(CSR_RESTART);
        default: u = mk_store(5, result_area());
      endcase
      x = env.push(u);
      settle();

      require(env.trap_cycles.size() == traps + 1, $sformatf("%s: %0d traps", what,
                                                             env.trap_cycles.size() - traps));
      require(issues(f) == 2, $sformatf("%s: faulted op issued %0d times", what, issues(f)));
      require(issues(x) == 1, $sformatf("%s: op behind it issued %0d times", what, issues(x)));
      if (env.trap_cycles.size() > traps && issued_at(x) > 0 &&
          issued_at(x) < env.trap_cycles[$]) begin
        edge_issues++;
      end else begin
        held_issues++;
      end
      if (kind == 15) begin
        row_data_t data;
        if (result_of(x, data)) begin
          require(data[ROW_IDX_W-1:0] == row_idx_t'(fault_row), $sformatf(
                  "%s: RESTART read %0d behind the faulted op", what, data[ROW_IDX_W-1:0]));
        end else begin
          fail($sformatf("%s: no RESTART result", what));
        end
      end

      // tiles that the replay and the op behind it leave, read back
      seen_tiles.push_back(f_tile);
      if (kind inside {0, 1}) seen_tiles.push_back(kind == 0 ? 5 : 6);
      if (kind inside {2, 7, 8, 12}) seen_tiles.push_back(N_IN_TILES + int'(u.c_tile));
      foreach (seen_tiles[n]) begin
        if (seen_tiles[n] >= N_IN_TILES) read_rows(seen_tiles[n] - N_IN_TILES);
        void'(env.push(mk_store(seen_tiles[n], result_area())));
      end
      settle();
    endtask

    // A LOAD of tile 7 waits for its faulting last row, an MMA on C0 issues beside it, and
    // the op behind the MMA would issue in its own cycle. The fault response moves over it.
    task release_round(int kind, int offset);
      addr_t base = fresh_image();
      addr_t held = base + addr_t'((ROWS - 1) * ROW_BYTES);
      int load;
      int mma;
      int x;
      int t;
      int traps = env.trap_cycles.size();
      uop_t u;
      string what;

      row_latency(base, 0, FAST);
      env.lsu.latency_once[held] = HELD;
      env.lsu.add_fault(held, 4'd9);
      load = env.push(mk_load(7, base));
      while (!waits_for(load, 1)) env.wait_cycles(1);

      case (kind)
        0: u = mk_readc(0, ROWS - 1);
        1: u = mk_zero(0);
        2: u = mk_load(N_IN_TILES, fresh_image());
        3: u = mk_mma(1, 2, 3, FMT_INT8);
        4: u = uop_blank(OP_RSVD);
        default: u = mk_readc(1, 4);
      endcase
      what = $sformatf("%s with the fault response at t+%0d", u.op.name(), offset);
      mma = env.push(mk_mma(0, 0, 1, FMT_INT8));
      x = env.push(u);
      env.wait_issue(mma, t);
      require(place_response(held, t + offset), $sformatf("%s: not placed", what));
      settle();
      read_rows(0);
      settle();

      require(env.trap_cycles.size() == traps + 1, $sformatf("%s: no trap", what));
      require(issues(load) == 2 && issues(mma) == 1 && issues(x) == 1, $sformatf(
              "%s: issued %0d, %0d and %0d times (LOAD, MMA, op)", what, issues(load),
              issues(mma), issues(x)));
      if (issued_at(x) == t + offset + 1) edge_issues++;
      if (env.trap_cycles.size() > traps && issued_at(x) > env.trap_cycles[$]) held_issues++;
    endtask

    function void expect_restart(int number, int row, string what);
      row_data_t data;
      if (!result_of(number, data)) begin
        fail($sformatf("%s: no RESTART result", what));
        return;
      end
      require(data[ROW_IDX_W-1:0] == row_idx_t'(row), $sformatf(
              "%s: RESTART reads %0d, expected %0d", what, data[ROW_IDX_W-1:0], row));
    endfunction

    // The replay faults again, on its restart row or on a later one
    task refault_round(bit store, int row, int again);
      addr_t base = store ? result_area() : fresh_image();
      int f;
      int read;
      int traps = env.trap_cycles.size();
      string what = $sformatf("%s faulting on row %0d, its replay on row %0d",
                              store ? "STORE" : "LOAD", row, again);
      row_latency(base, 0, FAST);
      env.lsu.add_fault(base + addr_t'(row * ROW_BYTES), 4'd3);
      f = env.push(store ? mk_store(4, base) : mk_load(3, base));
      void'(env.push(mk_mma(0, 3, 4, FMT_INT8)));
      while (done_at(f) < 0) env.wait_cycles(1);
      env.lsu.add_fault(base + addr_t'(again * ROW_BYTES), 4'd11);
      settle();
      read = env.push(mk_csrr(CSR_RESTART));
      void'(env.push(mk_store(store ? 4 : 3, result_area())));
      read_rows(0);
      settle();
      require(env.trap_cycles.size() == traps + 2, $sformatf("%s: %0d traps, expected 2", what,
                                                             env.trap_cycles.size() - traps));
      require(issues(f) == 3, $sformatf("%s: issued %0d times, expected 3", what, issues(f)));
      expect_restart(read, again, what);
    endtask

    // Two rows of one op fault, and the lower one answers last
    task two_rows_round(bit store, int low, int high);
      addr_t base = store ? result_area() : fresh_image();
      int f;
      int read;
      int traps = env.trap_cycles.size();
      string what = $sformatf("%s faulting on rows %0d and %0d, row %0d answered last",
                              store ? "STORE" : "LOAD", low, high, low);
      row_latency(base, 0, FAST);
      latency_of(base, low, 40);
      env.lsu.add_fault(base + addr_t'(low * ROW_BYTES), 4'd5);
      env.lsu.add_fault(base + addr_t'(high * ROW_BYTES), 4'd12);
      f = env.push(store ? mk_store(N_IN_TILES + 3, base) : mk_load(N_IN_TILES + 3, base));
      void'(env.push(mk_readc(3, high)));
      settle();
      read = env.push(mk_csrr(CSR_RESTART));
      void'(env.push(mk_csrr(CSR_FAULT_INFO)));
      read_rows(3);
      settle();
      require(env.trap_cycles.size() == traps + 1, $sformatf("%s: no trap", what));
      require(issues(f) == 2, $sformatf("%s: issued %0d times, expected 2", what, issues(f)));
      expect_restart(read, low, what);
    endtask

    task body();
      int pairs[4][2] = '{'{3, 10}, '{0, 15}, '{14, 15}, '{0, 1}};
      prepare();
      for (int store = 0; store < 2; store++) begin
        refault_round(1'(store), 0, 0);
        refault_round(1'(store), 6, 6);
        refault_round(1'(store), 6, 12);
        refault_round(1'(store), 15, 15);
        foreach (pairs[p]) two_rows_round(1'(store), pairs[p][0], pairs[p][1]);
      end
      for (int kind = 0; kind <= 16; kind++) begin
        for (int lag = 0; lag <= 2; lag += 2) begin
          memory_round(kind, ROWS - 1, lag);
          memory_round(kind, 0, lag);
        end
      end
      $display("memory rounds: %0d ops issued before the trap, %0d after", edge_issues,
               held_issues);
      edge_issues = 0;
      held_issues = 0;
      for (int kind = 0; kind < 6; kind++) begin
        for (int offset = 12; offset <= 26; offset++) release_round(kind, offset);
      end
      $display("held-op rounds: %0d ops issued in the cycle after the fault response, %0d after the trap",
               edge_issues, held_issues);
      require(edge_issues > 0, "no op issued in the cycle after a fault response");
      require(held_issues > 0, "no op was held by a fault freeze");
    endtask
  endclass

  // EVERY OP KIND RIGHT AFTER THE FLUSH THAT ENDS A FREEZE
  // A LOAD faults and traps with nothing queued, and the core flushes in the next cycle.
  // One op is then offered in the cycle after the flush, ahead of the replay when it is
  // independent of the faulted tile, or right behind the replay when it depends on it. In
  // the second half the op is first offered in the flush cycle itself.
  class hazard_after_flush_test extends hazard_test;
    int trap_lag = -1;  // trap after the done report of the faulted LOAD
    int flush_offers;  // ops offered in the flush cycle
    int first_after;  // ops accepted in the cycle after the flush

    function new(mxu_tb_env env);
      super.new(env, "hazard_after_flush");
    endfunction

    function uop_t make(op_e kind, bit ahead);
      case (kind)
        OP_MMA: return ahead ? mk_mma(0, 0, 1, FMT_INT8) : mk_mma(0, 7, 1, FMT_INT8);
        OP_LOAD: return mk_load(ahead ? 5 : 7, fresh_image());
        OP_STORE: return mk_store(ahead ? 4 : 7, result_area());
        OP_ZERO: return mk_zero(3);
        OP_READC: return mk_readc(3, 5);
        OP_CSRR: return mk_csrr(ahead ? CSR_FAULT_INFO : CSR_RESTART);
        OP_CSRW: return ahead ? mk_csrw(CSR_CFG, 32'h1) : mk_csrw(CSR_FFLAGS, '0);
        default: return uop_blank(OP_RSVD);
      endcase
    endfunction

    task round(op_e kind, bit ahead, bit in_flush);
      addr_t base = fresh_image();
      int load;
      int x = -1;
      int done;
      int traps = env.trap_cycles.size();
      int flushes;
      string what = $sformatf("%s %s the replay%s", kind.name(), ahead ? "ahead of" : "behind",
                              in_flush ? ", first offered in the flush cycle" : "");

      row_latency(base, 0, FAST);
      env.lsu.add_fault(base + addr_t'(9 * ROW_BYTES), 4'd2);
      env.cfg.trap_flush_max = 1;
      load = env.push(mk_load(7, base));
      while (done_at(load) < 0) env.wait_cycles(1);
      done = done_at(load);

      // pushed now, an op is offered two cycles later
      if (in_flush && trap_lag > 0) begin
        while (env.cycle < done + trap_lag - 1 && env.trap_cycles.size() == traps) begin
          env.wait_cycles(1);
        end
        if (env.trap_cycles.size() == traps) x = env.push(make(kind, ahead));
      end
      while (env.trap_cycles.size() == traps) env.wait_cycles(1);
      if (trap_lag < 0) trap_lag = env.trap_cycles[$] - done;
      flushes = env.flush_cycles.size();
      if (x >= 0 && env.core.flush && env.core.valid && env.core.offer.number == x) flush_offers++;
      if (x < 0) x = env.push(make(kind, ahead));

      // The replay goes behind the op, which the unit cannot tell from a new program.
      if (ahead) begin
        mxu_tb_op replays[$] = env.core.faulted_q;
        env.core.faulted_q.delete();
        foreach (replays[n]) begin
          uop_t u = replays[n].u;
          u.row = replays[n].fault_row;
          void'(env.push(u));
        end
      end
      settle();
      void'(env.push(mk_store(7, result_area())));
      read_rows(0);
      read_rows(3);
      settle();

      require(issues(x) == 1, $sformatf("%s: issued %0d times", what, issues(x)));
      require(env.flush_cycles.size() > flushes, $sformatf("%s: no flush after the trap", what));
      if (ahead && env.flush_cycles.size() > flushes && env.accept_of.exists(x)) begin
        require(env.accept_of[x] == env.flush_cycles[flushes] + 1, $sformatf(
                "%s: accepted %0d cycles after the flush, not in the next cycle", what,
                env.accept_of[x] - env.flush_cycles[flushes]));
        first_after++;
      end
    endtask

    // The queue is full when the trap comes, with readers of the faulted tile at its head
    task full_round(int flush_max);
      addr_t base = fresh_image();
      int load;
      int numbers[$];
      int traps = env.trap_cycles.size();
      row_latency(base, 0, FAST);
      latency_of(base, ROWS - 1, 60);
      env.lsu.add_fault(base + addr_t'((ROWS - 1) * ROW_BYTES), 4'd6);
      env.cfg.trap_flush_max = flush_max;
      load = env.push(mk_load(7, base));
      numbers.push_back(env.push(mk_mma(0, 7, 1, FMT_INT8)));
      numbers.push_back(env.push(mk_readc(0, ROWS - 1)));
      numbers.push_back(env.push(mk_zero(3)));
      numbers.push_back(env.push(mk_mma(1, 0, 1, FMT_INT8)));
      numbers.push_back(env.push(mk_load(5, fresh_image())));
      numbers.push_back(env.push(mk_store(N_IN_TILES + 3, result_area())));
      numbers.push_back(env.push(mk_readc(1, 2)));
      numbers.push_back(env.push(mk_csrr(CSR_STATUS)));
      numbers.push_back(env.push(mk_mma(2, 7, 7, FMT_INT4)));
      numbers.push_back(env.push(mk_readc(2, 9)));
      numbers.push_back(env.push(mk_csrw(CSR_CFG, 32'h0)));
      numbers.push_back(env.push(uop_blank(OP_RSVD)));
      settle();
      void'(env.push(mk_store(7, result_area())));
      settle();
      require(env.trap_cycles.size() == traps + 1, "full queue at the trap: no trap");
      require(issues(load) == 2, $sformatf("full queue at the trap: LOAD issued %0d times",
                                           issues(load)));
      foreach (numbers[n]) begin
        require(issues(numbers[n]) == 1, $sformatf(
                "full queue at the trap: op %0d behind the LOAD issued %0d times", n,
                issues(numbers[n])));
      end
    endtask

    task body();
      prepare();
      for (int flush_max = 1; flush_max <= 4; flush_max++) full_round(flush_max);
      for (int in_flush = 0; in_flush < 2; in_flush++) begin
        for (int ahead = 1; ahead >= 0; ahead--) begin
          foreach (HAZARD_KINDS[k]) round(HAZARD_KINDS[k], 1'(ahead), 1'(in_flush));
        end
      end
      $display("trap %0d cycles after the done report, %0d ops offered in the flush cycle",
               trap_lag, flush_offers);
      require(first_after == 2 * $size(HAZARD_KINDS), $sformatf(
              "%0d ops ahead of the replay were accepted in the cycle after the flush",
              first_after));
      require(flush_offers > 0, "no op was offered in the flush cycle");
    endtask
  endclass

  // CHAINS KEPT OR CUT BY A LATE OPERAND
  // Two INT MMAs on one C, the second held at the head by a LOAD of its A tile whose last
  // row answers in a sweep of latencies, so that it issues exactly 16 cycles after the first
  // and continues its chain, or later and does not. The same for the third op behind a
  // chain of two, and then an op of every kind between two MMAs that would chain.
  class hazard_chain_edge_test extends hazard_test;
    int gaps[int];  // rounds by the issue gap of the held MMA

    function new(mxu_tb_env env);
      super.new(env, "hazard_chain_edge");
    endfunction

    function void check_c(string what);
      int reads[$];
      read_all(0, reads);
      require_known(N_IN_TILES, what);
    endfunction

    task held_round(fmt_e fmt, int shape, int latency);
      addr_t base = fresh_image();
      int first;
      int previous;
      int held;
      string what = $sformatf("%s shape %0d, last LOAD row after %0d cycles", fmt.name(), shape,
                              latency);
      for (int r = 0; r < ROWS; r++) latency_of(base, r, FAST);
      latency_of(base, ROWS - 1, latency);
      void'(env.push(mk_load(2, base, 64, (shape == 1) ? 0 : ROWS - 1)));
      first  = env.push(mk_mma(0, 0, 1, fmt, 1, 0));
      previous = first;
      if (shape == 2) previous = env.push(mk_mma(0, 1, 0, fmt, 0, 1));
      held = env.push(mk_mma(0, 2, 1, fmt));
      settle();
      check_c(what);
      settle();
      require(issues(held) == 1, $sformatf("%s: issued %0d times", what, issues(held)));
      gaps[issued_at(held)-issued_at(previous)]++;
    endtask

    function uop_t between(int kind);
      case (kind)
        0: return mk_readc(0, ROWS - 1);
        1: return mk_readc(1, 3);
        2: return mk_zero(1);
        3: return mk_csrr(CSR_ID);
        4: return mk_load(5, fresh_image());
        5: return mk_store(N_IN_TILES + 1, result_area());
        6: return uop_blank(OP_RSVD);
        7: return mk_mma(1, 4, 5, FMT_INT8);
        8: begin
          addr_t base = fresh_image();
          row_latency(base, 0, FAST);
          return mk_load(3, base);
        end
        default: return mk_store(6, result_area());
      endcase
    endfunction

    task between_round(fmt_e fmt, int kind);
      int first;
      int x;
      int second;
      uop_t u;
      string what;
      first  = env.push(mk_mma(0, 0, 1, fmt, 1, 1));
      u      = between(kind);
      x      = env.push(u);
      second = env.push(mk_mma(0, 3, 1, fmt, 1, 0));
      what   = $sformatf("%s (case %0d) between two %s MMAs", u.op.name(), kind, fmt.name());
      settle();
      check_c(what);
      settle();
      require(issues(x) == 1 && issues(second) == 1, $sformatf("%s: issued %0d and %0d times",
                                                               what, issues(x), issues(second)));
      $display("%s: second MMA at t+%0d", what, issued_at(second) - issued_at(first));
    endtask

    task body();
      fmt_e fmts[2] = '{FMT_INT8, FMT_INT4};
      prepare();
      foreach (fmts[f]) begin
        for (int shape = 0; shape < 3; shape++) begin
          for (int latency = FAST; latency <= 46; latency++) held_round(fmts[f], shape, latency);
        end
        for (int kind = 0; kind < 10; kind++) between_round(fmts[f], kind);
      end
      foreach (gaps[g]) begin
        $display("held MMAs issued %0d cycles after the MMA before: %0d", g, gaps[g]);
      end
      require(gaps.exists(STEPS) && gaps.exists(STEPS + 1),
              "no held MMA issued exactly 16 and 17 cycles after the MMA before it");
    endtask
  endclass

  // LONG MEMORY STALLS
  // Every response held while four LOADs fill every tag and context, the request port held
  // low in the middle of a STORE, and one response held for 5000 cycles under other
  // traffic. Independent MMAs keep issuing 16 cycles apart through each stall, and the unit
  // must finish soon after the port frees.
  class hazard_mem_stall_test extends hazard_test;
    function new(mxu_tb_env env);
      super.new(env, "hazard_mem_stall");
    endfunction

    function void independent_mmas(int count, ref int numbers[$], input int skip_c = -1);
      int c = 0;
      for (int n = 0; n < count; n++) begin
        if (c == skip_c) c = (c + 1) % N_C_TILES;
        numbers.push_back(env.push(mk_mma(c, 4 + n % 4, 4 + (n + 1) % 4, FMT_INT8)));
        c = (c + 1) % N_C_TILES;
      end
    endfunction

    task responses_held();
      addr_t bases[4];
      int loads[4];
      int mmas[$];
      int fifth;
      int start;
      foreach (bases[t]) bases[t] = fresh_image();
      start = env.cycle;
      env.lsu.hold_until = start + STALL;
      foreach (bases[t]) loads[t] = env.push(mk_load(t, bases[t]));
      independent_mmas(24, mmas);
      void'(env.push(mk_readc(0, 3)));
      void'(env.push(mk_zero(3)));
      fifth = env.push(mk_load(N_IN_TILES + 3, fresh_image()));
      void'(env.push(mk_mma(0, 0, 1, FMT_INT8)));
      void'(env.push(mk_mma(1, 2, 3, FMT_INT8)));
      for (int c = 0; c < N_C_TILES; c++) void'(env.push(mk_store(N_IN_TILES + c, result_area())));
      while (env.cycle < start + STALL) env.wait_cycles(1);
      require(env.lsu.max_open >= OUTSTANDING_REQUESTS, $sformatf(
              "at most %0d requests were held, not %0d", env.lsu.max_open, OUTSTANDING_REQUESTS));
      require(issued_at(fifth) < 0, "a fifth LOAD issued while four held every context");
      require_gaps(mmas, "MMAs while every response is held");
      env.wait_quiet(1000);
      settle();
    endtask

    task ready_held();
      int store;
      int mmas[$];
      int held_cycles = 0;
      int waited = 0;
      int start;
      mxu_tb_op s;
      store = env.push(mk_store(N_IN_TILES + 1, result_area()));
      s = in_flight(store);
      while ((s == null || s.next_row < 5) && waited < 400) begin
        env.wait_cycles(1);
        waited++;
        s = in_flight(store);
      end
      require(s != null && s.next_row < ROWS, "the STORE was not half sent");
      env.cfg.req_ready_pct = 0;
      start = env.cycle;
      independent_mmas(12, mmas, 1);
      void'(env.push(mk_readc(2, 1)));
      void'(env.push(mk_load(5, fresh_image())));
      void'(env.push(mk_mma(0, 5, 4, FMT_INT8)));
      while (env.cycle < start + STALL) begin
        env.wait_cycles(1);
        if (env.s_req_valid) held_cycles++;
      end
      env.cfg.req_ready_pct = 100;
      require(held_cycles > STALL - 100, $sformatf("the request was held only %0d cycles",
                                                   held_cycles));
      require_gaps(mmas, "MMAs while the request port is held");
      env.wait_quiet(1000);
      settle();
    endtask

    task one_response_held();
      addr_t base = fresh_image();
      int slow;
      int quick[$];
      int store;
      int after;
      int mmas[$];
      latency_of(base, 3, LONG);
      slow = env.push(mk_load(0, base));
      for (int t = 1; t < 4; t++) quick.push_back(env.push(mk_load(t, fresh_image())));
      independent_mmas(8, mmas);
      for (int c = 1; c < N_C_TILES; c++) begin
        quick.push_back(env.push(mk_load(N_IN_TILES + c, fresh_image())));
      end
      void'(env.push(mk_mma(1, 1, 2, FMT_INT8)));
      store = env.push(mk_store(N_IN_TILES + 1, result_area()));
      after = env.push(mk_mma(0, 0, 3, FMT_INT8));
      env.wait_quiet(LONG + 1000);
      settle();
      foreach (quick[n]) begin
        require(done_at(quick[n]) >= 0 && done_at(quick[n]) < done_at(slow), $sformatf(
                "LOAD %0d behind the held one reported done in %0d, the held one in %0d", n,
                done_at(quick[n]), done_at(slow)));
      end
      require(issued_at(store) >= done_at(slow), "the STORE passed the held LOAD");
      require(issued_at(after) >= done_at(slow), "an MMA read the tile of the held LOAD");
      require_gaps(mmas, "MMAs beside the held response");
    endtask

    task body();
      prepare();
      responses_held();
      ready_held();
      one_response_held();
      require(rules.count("every context in use") > 0, "no cycle had every context in use");
    endtask
  endclass

  // CSR OPS BEHIND WORK IN FLIGHT
  class hazard_csr_flight_test extends hazard_test;
    uop_t work[$];  // ops pushed ahead of the next CSR op

    function new(mxu_tb_env env);
      super.new(env, "hazard_csr_flight");
    endfunction

    function uop_t csr_op(int kind);
      case (kind)
        0: return mk_csrr(CSR_FFLAGS);
        1: return mk_csrw(CSR_FFLAGS, '0);
        2: return mk_csrw(CSR_CFG, csr_data_t'($urandom_range(1, 0)));
        3: return mk_csrr(CSR_STATUS);
        default: return mk_csrw(CSR_FFLAGS, 32'h7);
      endcase
    endfunction

    function uop_t mma_in(fmt_e fmt, bit second = 1'b0);
      if (fmt == FMT_INT8 || fmt == FMT_INT4) return mk_mma(0, second ? 1 : 0, 1, fmt, 1, second);
      return mk_mma(1, second ? 3 : 2, 3, fmt);
    endfunction

    // Pushes the work, then the CSR op right behind it
    task behind(uop_t csr, string what);
      int last;
      int x;
      foreach (work[n]) last = env.push(work[n]);
      work.delete();
      x = env.push(csr);
      void'(env.push(mk_csrr(CSR_FFLAGS)));
      read_rows(0);
      read_rows(1);
      settle();
      require(issues(x) == 1, $sformatf("%s: issued %0d times", what, issues(x)));
      require(issued_at(x) > issued_at(last), $sformatf("%s: passed the op before it", what));
      $display("%s: issued %0d cycles after the last op before it", what,
               issued_at(x) - issued_at(last));
    endtask

    task body();
      prepare();
      fp_tiles();
      settle();

      // one MMA of each format, a chain and two MMAs on two C
      foreach (ALL_FMTS[f]) begin
        for (int k = 0; k < 5; k++) begin
          work.push_back(mma_in(ALL_FMTS[f]));
          behind(csr_op(k), $sformatf("CSR op %0d behind %s", k, ALL_FMTS[f].name()));
          work.push_back(mma_in(ALL_FMTS[f]));
          work.push_back(mma_in(ALL_FMTS[f], 1'b1));
          behind(csr_op(k), $sformatf("CSR op %0d behind two %s", k, ALL_FMTS[f].name()));
        end
      end
      for (int k = 0; k < 5; k++) begin
        work.push_back(mma_in(FMT_E5M2));
        work.push_back(mma_in(FMT_INT8));
        behind(csr_op(k), $sformatf("CSR op %0d behind E5M2 and INT8 on two C", k));
      end

      // CSRW between ops that would chain, and FFLAGS between FP ops on one C
      work.push_back(mma_in(FMT_INT8));
      work.push_back(mma_in(FMT_INT8, 1'b1));
      work.push_back(mk_csrw(CSR_CFG, 32'h1));
      work.push_back(mma_in(FMT_INT8));
      work.push_back(mma_in(FMT_INT8, 1'b1));
      behind(mk_csrw(CSR_CFG, 32'h0), "CFG written inside an INT8 chain");
      work.push_back(mma_in(FMT_E4M3));
      work.push_back(mk_csrw(CSR_FFLAGS, '0));
      work.push_back(mma_in(FMT_E5M2, 1'b1));
      behind(mk_csrr(CSR_FFLAGS), "FFLAGS cleared between FP ops on one C");
      work.push_back(mk_csrw(CSR_FFLAGS, 32'h7));
      work.push_back(mma_in(FMT_E4M3));
      behind(mk_csrw(CSR_FFLAGS, 32'h0), "FFLAGS set ahead of an FP op");

      // other work in flight
      for (int k = 0; k < 5; k++) begin
        work.push_back(mk_readc(0, 3));
        behind(csr_op(k), "CSR op behind a READC");
        work.push_back(mk_zero(0));
        behind(csr_op(k), "CSR op behind a ZERO");
        work.push_back(mk_load(N_IN_TILES + 1, fresh_image(1'b1, 1'b1)));
        behind(csr_op(k), "CSR op behind a LOAD");
        work.push_back(mk_store(N_IN_TILES, result_area()));
        behind(csr_op(k), "CSR op behind a STORE");
        work.push_back(uop_blank(OP_RSVD));
        work.push_back(mk_load(14, result_area()));
        behind(csr_op(k), "CSR op behind reserved ops");
      end
      require(rules.count("CSR op behind an MMA") > 0, "no CSR op met an MMA");
    endtask
  endclass

  // OPS AROUND THE REPLAY OF A FAULTED LOAD OR STORE
  // A LOAD or STORE faults on row 0, 9 or 15, which answers after 60 cycles. Behind it go
  // independent ops, which issue while it is in flight, and dependent ones, which wait at the
  // head, in either order. After the trap the core re-sends it with the ops that did not
  // issue, and more of both kinds are pushed in the trap cycle. The replay answers at once or
  // after 40 cycles, so that ops also issue while it is in flight. The rule monitor checks
  // every younger op against the faulted op from its issue until its replay reports done.
  class hazard_replay_test extends hazard_test;
    bit store;  // STOREs fault, else LOADs
    int early;  // independent ops issued before the done report of the faulted op

    function new(mxu_tb_env env, string name, bit store);
      super.new(env, name);
      this.store = store;
    endfunction

    // Ops behind a faulted op of this tile: independent when dependent is clear
    function void behind(int tile, int fault_row, bit dependent, ref uop_t ops[$]);
      int c = (tile >= N_IN_TILES) ? tile - N_IN_TILES : 0;
      int other = (c + 1) % N_C_TILES;
      int a = (tile == 2) ? 5 : 2;
      if (!dependent) begin
        // MMAs on two other C tiles, six of them so that some are still queued at the trap
        for (int n = 0; n < 6; n++) begin
          int mma_c = (n % 2 == 0) ? other : (other + 1) % N_C_TILES;
          ops.push_back(mk_mma(mma_c, store ? tile % N_IN_TILES : a, 6, FMT_INT8));
        end
        ops.push_back(mk_readc(other, 3));
        ops.push_back(mk_zero((other + 2) % N_C_TILES));
        if (store) begin
          ops.push_back(mk_readc(c, 15));
        end else begin
          ops.push_back(mk_load(7, fresh_image()));
          if (tile >= N_IN_TILES && fault_row > 0) ops.push_back(mk_readc(c, fault_row - 1));
        end
        return;
      end
      // a writer of the faulted op's tile first, as the op that meets it soonest
      ops.push_back(mk_load(tile, fresh_image()));
      if (store) begin
        if (tile >= N_IN_TILES) begin
          ops.push_back(mk_mma(c, 0, 1, FMT_INT8));
          ops.push_back(mk_zero(c));
        end
        ops.push_back(mk_load(5, fresh_image()));
        ops.push_back(mk_store(7, result_area()));
      end else begin
        if (tile >= N_IN_TILES) begin
          ops.push_back(mk_readc(c, fault_row));
          ops.push_back(mk_readc(c, ROWS - 1));
          ops.push_back(mk_mma(c, 0, 1, FMT_INT8));
          ops.push_back(mk_zero(c));
        end else begin
          ops.push_back(mk_mma(other, tile, 6, FMT_INT8));
          ops.push_back(mk_mma(other, 6, tile, FMT_INT8));
        end
        ops.push_back(mk_store(7, result_area()));
      end
    endfunction

    function void push_all(uop_t ops[$], ref int numbers[$]);
      foreach (ops[n]) numbers.push_back(env.push(ops[n]));
    endfunction

    task round(int tile, int fault_row, int replay_latency, bit dependent_first);
      addr_t base = store ? result_area() : fresh_image();
      int f;
      int traps = env.trap_cycles.size();
      int trap;
      int independent[$];
      int dependent[$];
      uop_t ops[$];
      string what = $sformatf(
          "%s of tile %0d faulting on row %0d, replay latency %0d, %s ops first", store ? "STORE" :
          "LOAD", tile, fault_row, replay_latency, dependent_first ? "dependent" : "independent");

      // the faulted op and the ops queued behind it
      row_latency(base, 0, FAST);
      latency_of(base, fault_row, SLOW);
      env.lsu.add_fault(base + addr_t'(fault_row * ROW_BYTES), cause_t'(fault_row % 15 + 1));
      f = env.push(store ? mk_store(tile, base) : mk_load(tile, base));
      for (int half = 0; half < 2; half++) begin
        bit dependent_now = (half == 0) == dependent_first;
        ops.delete();
        behind(tile, fault_row, dependent_now, ops);
        if (dependent_now) push_all(ops, dependent);
        else push_all(ops, independent);
      end

      // the replay answers after replay_latency
      while (done_at(f) < 0) env.wait_cycles(1);
      row_latency(base, fault_row, replay_latency);

      // ops sent in the trap cycle, which go behind the replay
      while (env.trap_cycles.size() == traps) env.wait_cycles(1);
      trap = env.trap_cycles[$];
      ops.delete();
      ops.push_back(mk_mma((tile % N_C_TILES + 3) % N_C_TILES, 4, 5, FMT_INT8));
      push_all(ops, independent);
      ops.delete();
      behind(tile, fault_row, 1'b1, ops);
      push_all(ops, dependent);
      settle();

      require(env.trap_cycles.size() == traps + 1, $sformatf("%s: %0d traps", what,
                                                             env.trap_cycles.size() - traps));
      require(issues(f) == 2, $sformatf("%s: issued %0d times, expected 2", what, issues(f)));
      foreach (independent[n]) begin
        require(issues(independent[n]) == 1, $sformatf(
                "%s: independent op %0d issued %0d times", what, n, issues(independent[n])));
        if (issued_at(independent[n]) >= 0 && issued_at(independent[n]) < done_at(f)) early++;
      end
      foreach (dependent[n]) begin
        require(issues(dependent[n]) == 1, $sformatf(
                "%s: dependent op %0d issued %0d times", what, n, issues(dependent[n])));
        require(issued_at(dependent[n]) > trap, $sformatf(
                "%s: dependent op %0d issued in cycle %0d, the trap came in %0d", what, n,
                issued_at(dependent[n]), trap));
      end
      if (!dependent_first) begin
        require(issued_at(independent[0]) < done_at(f), $sformatf(
                "%s: the first independent op issued in cycle %0d, after the done report in %0d",
                what, issued_at(independent[0]), done_at(f)));
      end

      // the tile as the replay and the ops behind it left it
      if (tile >= N_IN_TILES) read_rows(tile - N_IN_TILES);
      void'(env.push(mk_store(tile, result_area())));
      settle();
    endtask

    task body();
      int tiles[2];
      int fault_rows[3] = '{0, 9, ROWS - 1};
      int latencies[2] = '{FAST, 40};
      prepare();
      rules.seen.delete();
      tiles[0] = store ? 4 : 3;
      tiles[1] = store ? N_IN_TILES + 2 : N_IN_TILES + 1;
      foreach (tiles[t]) begin
        foreach (fault_rows[r]) begin
          foreach (latencies[l]) begin
            round(tiles[t], fault_rows[r], latencies[l], 1'b0);
            round(tiles[t], fault_rows[r], latencies[l], 1'b1);
          end
        end
      end
      $display("independent ops issued before the done report of the faulted op: %0d", early);
      require(rules.count("faulted op watched") > 0, "no faulted op was watched");
      require(rules.count("op issued before the done report of a faulted op") > 0,
              "no op issued while a faulted op was in flight");
      require(rules.count("replay issued") > 0, "no replay issued");
      require(rules.count("op issued while a replay is in flight") > 0,
              "no op issued while a replay was in flight");
      require(rules.count("replay done") > 0, "no replay reported done");
      require(rules.count("dependent op issued after its replay") > 0,
              "no dependent op issued after its replay");
    endtask
  endclass

  // DRAWN STREAM ON FEW TILES
  // Three input tiles, two C tiles and two memory slots, so that most ops meet an older op
  // on a tile or an address.
  class hazard_rand_test extends crand_test;
    mxu_tb_rules rules;

    function new(mxu_tb_env env, string name);
      super.new(env, name, 500);
      rules = env.rules;
      env.item.c_dep_mix.constraint_mode(0);
      env.item.c_dep_rules.constraint_mode(0);
      env.item.c_tile_mix.constraint_mode(0);
    endfunction

    virtual function bit draw_cfg();
      if (!faulty) return env.cfg.randomize() with {gap_pct <= 10;};
      return env.cfg.randomize() with {
        gap_pct <= 10;
        fault_per_mille inside {[fault_min : fault_max]};
        flush_per_mille inside {[flush_min : flush_max]};
      };
    endfunction

    virtual function bit draw_op();
      return env.item.randomize() with {
        dep == DEP_NONE;
        c_tile inside {[0 : 1]};
        a_tile inside {[0 : 2]};
        b_tile inside {[0 : 2]};
        tile_roll < 3 -> tile >= 4'(N_TILES);
        tile_roll >= 3 -> tile inside {0, 1, 2, 8, 9};
        base_slot inside {[0 : 1]};
      };
    endfunction

    task body();
      rules.self_check();
      super.body();
      require(rules.count("CSR op behind an MMA") > 0, "no CSR op met an MMA");
      require(rules.count("writer behind a STORE of its tile") > 0,
              "no writer met a STORE of its tile");
      require(rules.count("LOAD behind an MMA that reads its tile") > 0,
              "no LOAD met an MMA that reads its tile");
    endtask
  endclass

  class hazard_rand_fault_test extends hazard_rand_test;
    function new(mxu_tb_env env, string name);
      super.new(env, name);
      allow_faults(6, 20, 1, 4);
    endfunction

    task body();
      super.body();
      require_traps_and_flushes();
    endtask
  endclass

endpackage
