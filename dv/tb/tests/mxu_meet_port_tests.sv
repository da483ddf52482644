// Top-level tests where ops on other tiles meet a drain, and two LOADs meet on the done port.
package mxu_tb_meet_port_tests_pkg;
  import mxu_pkg::*;
  import mxu_ref_pkg::*;
  import mxu_tb_pkg::*;
  import mxu_tb_tests_pkg::*;
  import mxu_tb_fp_tests_pkg::*;
  import mxu_tb_meet_tests_pkg::*;
  import mxu_tb_hazard_tests_pkg::*;

  localparam int LOAD_LEAD = 8;  // a LOAD is offered this much earlier, so its rows meet the drain
  localparam int FIRST_OFFSET = 12;
  localparam int LAST_OFFSET = 23;

  // SHARED
  virtual class meet_port_test extends hazard_test;
    int response_numbers[$];  // LSU responses, by program number and cycle
    int response_cycles[$];

    function new(mxu_tb_env env, string name);
      super.new(env, name);
    endfunction

    // The response planned at a tick is driven in the next cycle.
    task response_monitor();
      forever begin
        @(env.tick);
        if (env.lsu.rsp_valid && !env.lsu.rsp_stale && env.sb.tag_op[env.lsu.rsp.tag] != null) begin
          response_numbers.push_back(env.sb.tag_op[env.lsu.rsp.tag].number);
          response_cycles.push_back(env.cycle + 1);
        end
      end
    endtask

    task begin_test();
      fork
        response_monitor();
      join_none
      prepare();
    endtask

    // Result of a READC against a row that the test wrote itself
    function void expect_row(int number, row_data_t expected, string what);
      row_data_t data;
      if (!result_of(number, data)) begin
        fail($sformatf("%s: no result", what));
        return;
      end
      require(data == expected, $sformatf("%s: READC returned %0h, expected %0h", what,
                                          data[127:0], expected[127:0]));
    endfunction
  endclass

  // OPS ON ANOTHER C AROUND A DRAIN
  // An MMA on C0 (INT8, E4M3, or the second op of an INT4 chain) drains at t+18 and t+19.
  // A ZERO, a STORE, a LOAD or a READC of C1 is placed so that it issues, or its rows
  // land, from before to after the drain. Both tiles are then read back.
  class meet_drain_neighbour_test extends meet_port_test;
    bit accept_hit[int];  // kind x 100 + accept offset
    int issue_offsets[int];  // rounds by kind x 100 + issue offset
    bit response_hit[int];  // LOAD response offsets

    function new(mxu_tb_env env);
      super.new(env, "meet_drain_neighbour");
    endfunction

    function string kind_name(int kind);
      case (kind)
        0: return "ZERO of C1";
        1: return "STORE of C1";
        2: return "LOAD into C1";
        default: return "READC of C1";
      endcase
    endfunction

    function uop_t producer_op(int producer, bit second);
      case (producer)
        0: return mk_mma(0, 0, 1, FMT_INT8, 1, 0);
        1: return mk_mma(0, 2, 3, FMT_E4M3);
        default: return second ? mk_mma(0, 5, 4, FMT_INT4, 0, 1) : mk_mma(0, 4, 5, FMT_INT4);
      endcase
    endfunction

    task point(int producer, int kind, int offset);
      row_data_t c0_rows[ROWS];
      row_data_t c1_rows[ROWS];
      row_data_t new_rows[ROWS];
      addr_t new_base = next_image();
      addr_t area = result_area();
      int last;
      int t;
      int x;
      int lead = (kind == 2) ? LOAD_LEAD : 0;
      int c0_reads[$];
      int c1_reads[$];
      uop_t u;
      string what = $sformatf("%s accepted at t+%0d of producer %0d", kind_name(kind),
                              offset - lead, producer);

      // known images in both C tiles
      foreach (c0_rows[r]) c0_rows[r] = (producer == 1) ? fp32_row() : rand_row();
      env.load_tile(N_IN_TILES + 0, next_image(), c0_rows);
      foreach (c1_rows[r]) c1_rows[r] = rand_row();
      env.load_tile(N_IN_TILES + 1, next_image(), c1_rows);
      write_image(new_base, new_rows);
      row_latency(new_base, 0, FAST);
      settle();

      last = env.push(producer_op(producer, 1'b0));
      if (producer == 2) last = env.push(producer_op(producer, 1'b1));
      env.wait_issue(last, t);
      while (env.cycle < t + offset - lead - 2) env.wait_cycles(1);
      case (kind)
        0: u = mk_zero(1);
        1: u = mk_store(N_IN_TILES + 1, area);
        2: u = mk_load(N_IN_TILES + 1, new_base);
        default: u = mk_readc(1, offset % ROWS);
      endcase
      x = env.push(u);
      read_all(0, c0_reads);
      read_all(1, c1_reads);
      settle();

      require(issues(x) == 1, $sformatf("%s: issued %0d times", what, issues(x)));
      require_known(N_IN_TILES + 0, what);
      require_known(N_IN_TILES + 1, what);
      if (env.accept_of.exists(x)) accept_hit[kind*100+env.accept_of[x]-t] = 1'b1;
      issue_offsets[kind*100+issued_at(x)-t]++;
      foreach (response_numbers[n]) begin
        if (response_numbers[n] == x) response_hit[response_cycles[n]-t] = 1'b1;
      end

      // C1 against the rows that the test wrote, apart from the model
      case (kind)
        0: foreach (c1_reads[r]) expect_row(c1_reads[r], '0, $sformatf("%s, row %0d", what, r));
        1: require_memory(area, c1_rows, what);
        2: begin
          foreach (c1_reads[r]) expect_row(c1_reads[r], new_rows[r], $sformatf("%s, row %0d", what, r));
        end
        default: begin
          expect_row(x, c1_rows[offset%ROWS], what);
          foreach (c1_reads[r]) expect_row(c1_reads[r], c1_rows[r], $sformatf("%s, row %0d", what, r));
        end
      endcase
    endtask

    task body();
      begin_test();
      for (int t = 2; t < 4; t++) begin
        row_data_t rows[ROWS];
        foreach (rows[r]) rows[r] = fp_row(0);
        env.load_tile(t, next_image(), rows);
      end
      settle();
      for (int producer = 0; producer < 3; producer++) begin
        for (int kind = 0; kind < 4; kind++) begin
          for (int offset = FIRST_OFFSET; offset <= LAST_OFFSET; offset++) begin
            point(producer, kind, offset);
          end
        end
      end

      foreach (issue_offsets[key]) begin
        $display("%s issued at t+%0d in %0d rounds", kind_name(key / 100), key % 100,
                 issue_offsets[key]);
      end

      // Every kind must be ready to issue, or its rows arrive, in both drain beats.
      for (int kind = 0; kind < 4; kind++) begin
        for (int beat = 0; beat < 2; beat++) begin
          if (kind == 2) begin
            require(response_hit.exists(DRAIN_BEAT0 + beat), $sformatf(
                    "no LOAD response came at t+%0d", DRAIN_BEAT0 + beat));
          end else begin
            require(accept_hit.exists(kind * 100 + DRAIN_BEAT0 + beat - queue_latency), $sformatf(
                    "no %s was taken so that it could issue at t+%0d", kind_name(kind),
                    DRAIN_BEAT0 + beat));
          end
        end
      end
    endtask
  endclass

  // TWO LOADS ON THE DONE PORT
  // Two LOADs are in flight, each waiting for its last row. The two last responses are
  // placed up to four cycles apart in either order, with a fault on neither, either or
  // both, so that the two done reports meet on the port. Note that the LSU model sends a
  // response two cycles after it is placed at the soonest, so the younger row comes at most
  // two cycles before the older one, and the lags printed for those rounds are too long.
  class meet_done_port_test extends meet_port_test;
    int adjacent;  // rounds whose first done reports came in adjacent cycles
    int order_rounds;
    int input_lags[int];  // rounds by cycles from the last response to the done report
    int c_lags[int];

    function new(mxu_tb_env env);
      super.new(env, "meet_done_port");
    endfunction

    function void note_lag(int tile, int lag);
      if (tile < N_IN_TILES) input_lags[lag]++;
      else c_lags[lag]++;
    endfunction

    task round(int older_tile, int younger_tile, int faults, int gap);
      row_data_t older_rows[ROWS];
      row_data_t younger_rows[ROWS];
      addr_t older_base = next_image();
      addr_t younger_base = next_image();
      addr_t older_last = older_base + addr_t'((ROWS - 1) * ROW_BYTES);
      addr_t younger_last = younger_base + addr_t'((ROWS - 1) * ROW_BYTES);
      addr_t older_area = result_area();
      addr_t younger_area = result_area();
      int older;
      int younger;
      int response;
      int waited = 0;
      int traps = env.trap_cycles.size();
      bit older_fault = faults[0];
      bit younger_fault = faults[1];
      string what = $sformatf("LOADs into tiles %0d and %0d, faults %0d, younger last row %0d cycles after the older",
                              older_tile, younger_tile, faults, gap);

      write_image(older_base, older_rows);
      write_image(younger_base, younger_rows);
      row_latency(older_base, 0, FAST);
      row_latency(younger_base, 0, FAST);
      env.lsu.latency_once[older_last] = HELD;
      env.lsu.latency_once[younger_last] = HELD;
      if (older_fault) env.lsu.add_fault(older_last, 4'd5);
      if (younger_fault) env.lsu.add_fault(younger_last, 4'd10);
      older   = env.push(mk_load(older_tile, older_base));
      younger = env.push(mk_load(younger_tile, younger_base));
      while (!(waits_for(older, 1) && waits_for(younger, 1)) && waited < 400) begin
        env.wait_cycles(1);
        waited++;
      end
      response = env.cycle + 4;
      require(place_response(older_last, response) &&
                  place_response(younger_last, response + gap),
              $sformatf("%s: the last rows could not be placed", what));
      settle();

      void'(env.push(mk_store(older_tile, older_area)));
      void'(env.push(mk_store(younger_tile, younger_area)));
      settle();

      require(env.trap_cycles.size() == traps + int'(older_fault || younger_fault), $sformatf(
              "%s: %0d traps", what, env.trap_cycles.size() - traps));
      require(dones(older) == 1 + int'(older_fault) && dones(younger) == 1 + int'(younger_fault),
              $sformatf("%s: %0d and %0d done reports", what, dones(older), dones(younger)));
      require(issues(older) == 1 + int'(older_fault) && issues(younger) == 1 + int'(younger_fault),
              $sformatf("%s: issued %0d and %0d times", what, issues(older), issues(younger)));
      require_memory(older_area, older_rows, $sformatf("%s, older tile", what));
      require_memory(younger_area, younger_rows, $sformatf("%s, younger tile", what));

      if (dones(older) > 0 && dones(younger) > 0) begin
        int older_done = done_at(older);
        int younger_done = done_at(younger);
        if (older_done - younger_done == 1 || younger_done - older_done == 1) adjacent++;

        // The LSU sends one response a cycle, so with no gap either may go first.
        if (gap != 0) begin
          note_lag(older_tile, older_done - response);
          note_lag(younger_tile, younger_done - response - gap);
          order_rounds++;
          require((younger_done < older_done) == (gap < 0), $sformatf(
                  "%s: done reports in cycles %0d (older) and %0d (younger), last responses in %0d and %0d",
                  what, older_done, younger_done, response, response + gap));
        end
      end
    endtask

    task body();
      int pairs[4][2] = '{'{4, 5}, '{4, N_IN_TILES + 2}, '{N_IN_TILES + 2, 5},
                          '{N_IN_TILES + 2, N_IN_TILES + 3}};
      begin_test();
      foreach (pairs[p]) begin
        for (int faults = 0; faults < 4; faults++) begin
          for (int gap = -4; gap <= 4; gap++) round(pairs[p][0], pairs[p][1], faults, gap);
        end
      end
      foreach (input_lags[lag]) begin
        $display("LOAD into an input tile: done %0d cycles after its last response in %0d rounds",
                 lag, input_lags[lag]);
      end
      foreach (c_lags[lag]) begin
        $display("LOAD into a C tile: done %0d cycles after its last response in %0d rounds", lag,
                 c_lags[lag]);
      end
      $display("first done reports in adjacent cycles in %0d rounds, order checked in %0d",
               adjacent, order_rounds);
      require(adjacent > 0, "no two done reports came in adjacent cycles");
    endtask
  endclass

endpackage
