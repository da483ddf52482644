// PROTOCOL MODEL CASES
// The counterexamples of the memory-protocol model (Attention engine memory-protocol model,
// Counterexamples), replayed at the top level.
class protocol_test extends mxu_att_tb_test;
  function new(mxu_att_tb_env env, string name);
    super.new(env, name);
  endfunction

  task wait_taken_read(mxu_att_tb_cmd c, int limit = 2000);
    int start = env.cycle;
    while (c.reads == 0 && env.cycle - start < limit) env.wait_cycles(1);
    require(c.reads == 1 && c.outstanding == 1, $sformatf("%s: %0d reads, %0d open, one expected",
                                                           c.show(), c.reads, c.outstanding));
  endtask

  task body();
    mxu_att_tb_stim st;
    mxu_att_tb_cmd a;
    mxu_att_tb_cmd b;
    mxu_att_tb_cmd next;
    addr_t row;

    case (name)
      // the fence lifts only after the older writes have answered
      "att_fence_write_rsp": begin
        env.cfg.random_latency(4, 20, 100);
        env.lsu.write_delay = 80;
        a = env.push(stim(8, 1'b1, 0, 0, 16));
        st = stim(4, 1'b0, 0, 0, 32);
        st.fence = 1'b1;
        b = env.push(st);
        env.wait_quiet();
        require_ok(a);
        require_ok(b);
        require(b.first_input_cycle > a.last_write_rsp_cycle,
                $sformatf("fenced read in cycle %0d, last O write response of the older command in cycle %0d",
                          b.first_input_cycle, a.last_write_rsp_cycle));
      end

      // one and two blocks both ways round, with and without a Q fault of the older command
      "att_fence_order": begin
        env.cfg.random_latency(4, 30, 90);
        for (int older_blocks = 1; older_blocks <= 2; older_blocks++) begin
          for (int fault = 0; fault < 2; fault++) begin
            a = env.push(stim(8, 1'b1, 0, 0, 16 * older_blocks));
            if (fault) env.lsu.add_fault(edge_row(a, READ_Q, 1'b0), 4'd2, 1'b1);
            st = stim(8, 1'b1, 0, 0, 16 * (3 - older_blocks));
            st.fence = 1'b1;
            b = env.push(st);
            env.wait_quiet(8000);
            require(a.report_cycle >= 0 && b.report_cycle >= 0,
                    $sformatf("older command of %0d blocks%s: reports in cycles %0d and %0d",
                              older_blocks, fault ? " with a Q fault" : "", a.report_cycle,
                              b.report_cycle));
            require(a.seen.status == (fault ? DONE_FAULT : DONE_OK), $sformatf("older command reported %s",
                                                                                  show_done(a.seen)));
            require_ok(b);
          end
        end
      end

      // responses in the cycle after each request
      "att_tag_reuse": begin
        env.cfg.fixed_latency(1);
        for (int n = 0; n < 6; n++) void'(env.push(rand_stim(3)));
        env.wait_quiet();
        foreach (env.pushed[n]) require_ok(env.pushed[n]);
        require(env.req_with_rsp > 100, $sformatf("a request and a response met in %0d cycles only",
                                                  env.req_with_rsp));
      end

      // reset with the descriptor read open, answered after the reset
      "att_reset_mid": begin
        env.cfg.fixed_latency(4);
        a = env.push(stim(8, 1'b1, 0, 0, 32));
        env.lsu.hold_row(a.desc_addr, 30);
        wait_taken_read(a);
        env.drv.drop_commands();
        env.reset_begin(1);
        next = env.push(rand_stim(2));
        env.wait_reset_end();
        env.wait_quiet();
        require(next.accept_cycle == env.reset_end_cycle,
                $sformatf("command taken in cycle %0d, reset ended in cycle %0d", next.accept_cycle,
                          env.reset_end_cycle));
        require(env.last_stale_rsp > env.reset_end_cycle, "the old response came before the reset ended");
        require(next.first_req_cycle > env.last_stale_rsp,
                $sformatf("first request in cycle %0d, the old response in cycle %0d",
                          next.first_req_cycle, env.last_stale_rsp));
        require_ok(next);
      end

      // the younger of two faulted reads answers first
      "att_two_faults_younger_first": begin
        env.cfg.random_latency(4, 8, 100);
        a = env.push(stim(8, 1'b1, 0, 0, 32));
        row = edge_row(a, READ_Q, 1'b0);
        env.lsu.add_fault(row, 4'd3, 1'b1);
        env.lsu.hold_row(row, 80);
        env.lsu.add_fault(edge_row(a, READ_K, 1'b0), 4'd9, 1'b1);
        b = env.push(rand_stim(2));
        env.wait_quiet();
        require(a.first_fault_stream == READ_K, $sformatf("the first faulted response was of stream %s, K expected",
                                                            STREAM_NAME[a.first_fault_stream]));
        require(a.seen.status == DONE_FAULT && a.seen.stream == READ_Q && a.seen.addr == row &&
                a.seen.cause == 4'd3, $sformatf("reported %s, the Q row fault expected", show_done(a.seen)));
        require_ok(b);
      end

      // abort with the descriptor read held back
      "att_abort_drain": begin
        env.cfg.fixed_latency(4);
        a = env.push(stim(8, 1'b1, 0, 0, 32));
        env.lsu.hold_row(a.desc_addr, 60);
        wait_taken_read(a);
        env.abort();
        next = env.push(rand_stim(2));
        env.wait_quiet();
        require(a.seen.status == DONE_ABORTED && a.report_cycle > a.last_rsp_cycle,
                $sformatf("%s reported in cycle %0d, its descriptor answered in cycle %0d",
                          show_done(a.seen), a.report_cycle, a.last_rsp_cycle));
        require(next.accept_cycle == env.abort_ready_cycle, "command not taken when o_cmd_ready rose");
        require_ok(next);
      end

      // the last O write held back, then faulted
      default: begin
        env.cfg.random_latency(4, 20, 100);
        a = env.push(stim(8, 1'b1, 0, 0, 16));
        row = a.o_row_addr(a.o_row_count() - 1);
        env.lsu.add_fault(row, 4'd10, 1'b1);
        env.lsu.hold_row(row, 100);
        b = env.push(rand_stim(2));
        env.wait_quiet();
        require(a.seen.status == DONE_FAULT && a.seen.stream == WRITE_O && a.seen.addr == row &&
                a.seen.cause == 4'd10, $sformatf("reported %s, the last O row expected", show_done(a.seen)));
        require(a.report_cycle > a.last_write_rsp_cycle, "reported before the last write answered");
        require(a.o_seen.size() == a.o_row_count(), "O rows missing");
        require_ok(b);
      end
    endcase
  endtask
endclass
