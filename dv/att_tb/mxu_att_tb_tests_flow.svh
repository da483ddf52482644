// FP8 bytes of V for a writer of chosen outputs
localparam logic [7:0] V_PLAIN[8] = '{8'h38, 8'hBC, 8'h30, 8'h40, 8'h34, 8'hB8, 8'h3A, 8'h44};
localparam logic [7:0] V_PAGES[8] = '{8'h38, 8'h00, 8'h3C, 8'h00, 8'h42, 8'h00, 8'h46, 8'h00};
localparam int PAGES_OF_V[4] = '{8, 12, 20, 28};  // BF16 words of V_PAGES x 2^-130
localparam fp32_t FP32_ONE = 32'h3F80_0000;
localparam fp32_t FP32_2_M130 = 32'h0008_0000;  // 2^-130, subnormal

// MEMORY ORDER
// A writer puts its O over the Q rows, the K and V rows or the block-table row of a reader
// that follows it. The writer's V elements are equal across its one block, so l and O are
// exact and each BF16 output is exactly V element d times out_scale. Its O bytes are then
// chosen values that are finite in both FP8 formats, or small page numbers.
class fence_test extends mxu_att_tb_test;
  string target;  // q, kv or bt
  bit fenced;

  function new(mxu_att_tb_env env, string name, string target, bit fenced);
    super.new(env, name);
    this.target = target;
    this.fenced = fenced;
  endfunction

  function mxu_att_tb_stim writer(int g, logic [7:0] values[8], fp32_t out_scale);
    mxu_att_tb_stim st = stim(g, 1'b0, 0, 0, 16);
    st.out_bf16 = 1'b1;
    foreach (values[n]) st.v_fixed.push_back(values[n]);
    st.auto_out_scale = 1'b0;
    st.out_scale = out_scale;
    st.label = $sformatf("writer for the %s of the next command", target);
    return st;
  endfunction

  function void place_o(mxu_att_tb_cmd w, addr_t x);
    descriptor_t desc = w.desc;
    desc.o_addr = x;
    patch_desc(w, desc);
  endfunction

  // Fresh K and V rows for the tokens of page p at page number ppn
  function void fill_page(mxu_att_tb_cmd c, int unsigned p, int unsigned ppn);
    int per_page = c.tokens_per_page();
    for (int unsigned t = p * per_page; t < (p + 1) * per_page; t++) begin
      if (t < c.desc.start_token || t >= c.desc.end_token) continue;
      for (int h = 0; h < c.d() / ROW_BYTES; h++) begin
        for (int v = 0; v < 2; v++) begin
          row_data_t row;
          addr_t base = v ? c.desc.v_base : c.desc.k_base;
          addr_t a = base + (addr_t'(ppn) << c.desc.cfg.page_shift) +
              addr_t'(t % per_page) * addr_t'(c.desc.token_stride) + addr_t'(h * ROW_BYTES);
          for (int b = 0; b < ROW_BYTES; b++) row[8*b+:8] = fp8_rand(1'b0, -3, 1);
          env.mem.write_row(a, row);
        end
      end
    end
  endfunction

  task body();
    mxu_att_tb_stim st;
    mxu_att_tb_cmd reader;
    mxu_att_tb_cmd writers[$];
    env.cfg.random_latency(4, 30, 85);

    case (target)
      "q": begin
        writers.push_back(env.push(writer(2, V_PLAIN, FP32_ONE)));
        st = stim(4, 1'b0, 0, 0, 16 + $urandom_range(32, 0));
        st.fence = fenced;
        reader = env.push(st);
        place_o(writers[0], reader.desc.q_addr);
      end
      "kv": begin
        writers.push_back(env.push(writer(4, V_PLAIN, FP32_ONE)));
        writers.push_back(env.push(writer(4, V_PLAIN, FP32_ONE)));
        st = stim(8, 1'b0, 0, 0, 16);
        st.stride = ROW_BYTES;
        st.fence = fenced;
        reader = env.push(st);
        // K rows of tokens 0..7 and V rows of tokens 4..11
        place_o(writers[0], token_row(reader, 1'b0, 0));
        place_o(writers[1], token_row(reader, 1'b1, 4));
      end
      default: begin
        writers.push_back(env.push(writer(1, V_PAGES, FP32_2_M130)));
        st = stim(8, 1'b1, 0, 0, 64);
        st.bt_unaligned = 1'b0;
        st.fence = fenced;
        reader = env.push(st);
        place_o(writers[0], reader.desc.bt_addr);
        foreach (PAGES_OF_V[p]) fill_page(reader, p, PAGES_OF_V[p]);
      end
    endcase
    void'(env.push(rand_stim(2)));

    env.wait_quiet();
    foreach (env.pushed[n]) require_ok(env.pushed[n]);
    foreach (writers[n]) require(writers[n].exp_flags == 0, "a writer expects a NaN or overflow output");
    require(reader.refreshed, "the reader was never predicted from the writer's O");
    if (fenced) begin
      require(reader.o_changed, "the writer's O does not change the reader's result");
      foreach (writers[n]) begin
        require(reader.first_input_cycle > writers[n].report_cycle,
                $sformatf("fenced reader's first read after its descriptor in cycle %0d, the writer reported in cycle %0d",
                          reader.first_input_cycle, writers[n].report_cycle));
      end
    end
  endtask
endclass

// RESET IN TRAFFIC
// The LSU answers slowly, so many requests are open at the reset and answer after it. A
// command is offered from inside the reset and must be taken in the first cycle after it.
class reset_test extends mxu_att_tb_test;
  string phase;  // traffic, abort, fault or state

  function new(mxu_att_tb_env env, string name, string phase);
    super.new(env, name);
    this.phase = phase;
  endfunction

  // Resets for n cycles with a command offered from the reset on, and checks that it is
  // taken in the first cycle after the reset and runs normally.
  task reset_with_command(int n);
    mxu_att_tb_cmd c;
    int hold = env.cfg.idle_hold;
    int opened = env.lsu.outstanding();
    env.drv.drop_commands();
    env.reset_begin(n);
    c = env.push(rand_stim(3));
    env.wait_reset_end();
    require(c.accept_cycle == env.reset_end_cycle,
            $sformatf("command offered in reset taken in cycle %0d, the reset ended in cycle %0d",
                      c.accept_cycle, env.reset_end_cycle));
    env.wait_quiet();
    require_ok(c);
    require(c.first_req_cycle >= env.reset_end_cycle + hold,
            $sformatf("first request in cycle %0d, i_mem_idle held low until cycle %0d",
                      c.first_req_cycle, env.reset_end_cycle + hold));
    $display("reset of %0d cycles with %0d requests open, i_mem_idle held %0d cycles", n, opened, hold);
  endtask

  task wait_open(int count, int limit = 20000);
    int start = env.cycle;
    while (env.lsu.outstanding() < count && env.cycle - start < limit) env.wait_cycles(1);
    require(env.lsu.outstanding() >= count, $sformatf("never %0d requests open", count));
  endtask

  // Reset values in every cycle of a quiet stretch after reset
  task check_quiet_outputs(int cycles, bit want_idle);
    repeat (cycles) begin
      env.wait_cycles(1);
      require(outputs_known(), $sformatf("unknown output in cycle %0d after reset", env.cycle));
      require(env.s_cmd_ready && env.s_reg_ready && !env.s_done_valid && !env.s_req_valid &&
              !env.s_reg_rvalid && (env.s_idle || !want_idle),
              $sformatf("outputs after reset in cycle %0d: ready %0d reg_ready %0d done %0d req %0d rvalid %0d idle %0d",
                        env.cycle, env.s_cmd_ready, env.s_reg_ready, env.s_done_valid,
                        env.s_req_valid, env.s_reg_rvalid, env.s_idle));
    end
  endtask

  task body();
    mxu_att_tb_cmd a;
    logic [REG_W-1:0] data;
    env.cfg.random_latency(20, 60, 100);

    case (phase)
      "traffic": begin
        // reads outstanding
        env.cfg.idle_hold = 120;
        a = env.push(stim(8, 1'b1, 2, 0, 256));
        void'(env.push(rand_stim(3)));
        wait_open(20);
        reset_with_command(1);

        // O writes in flight
        env.cfg.idle_hold = 40;
        a = env.push(stim(8, 1'b1, 0, 0, 32));
        while (a.writes < 4 && env.cycle < watchdog) env.wait_cycles(1);
        require(a.writes >= 4 && a.writes < a.o_row_count(), $sformatf("reset after %0d of %0d O rows",
                                                                      a.writes, a.o_row_count()));
        require(env.lsu.outstanding() > 0, "no write open at the reset");
        reset_with_command(3);
      end
      "abort": begin
        a = env.push(stim(8, 1'b1, 1, 0, 256));
        void'(env.push(rand_stim(3)));
        wait_open(12);
        env.abort();
        env.wait_cycles(3);
        require(env.sb.aborting && env.lsu.engine_open(env.cycle), "the abort had drained before the reset");
        reset_with_command(2);
      end
      "fault": begin
        a = env.push(stim(8, 1'b1, 0, 0, 128));
        env.lsu.add_fault(edge_row(a, READ_K, 1'b0), 4'd3, 1'b1);
        void'(env.push(rand_stim(3)));
        while (!(a.read_fault && a.outstanding > 2) && env.cycle < watchdog) env.wait_cycles(1);
        require(a.read_fault && a.outstanding > 2, "no fault drain to reset into");
        reset_with_command(1);
      end
      default: begin
        // from the random initial state of the simulator
        env.reset_begin(2);
        env.wait_reset_end();
        check_quiet_outputs(16, 1'b1);
        for (int r = 0; r <= 'h2C; r += 4) env.reg_read(8'(r), data);
        a = env.push(rand_stim(2));
        env.wait_quiet();
        require_ok(a);

        // out of traffic, one cycle of reset
        a = env.push(stim(8, 1'b1, 0, 0, 128));
        wait_open(10);
        env.drv.drop_commands();
        env.reset_begin(1);
        env.wait_reset_end();
        check_quiet_outputs(16, 1'b0);
        for (int r = 0; r <= 'h2C; r += 4) env.reg_read(8'(r), data);
        env.wait_quiet();
        a = env.push(rand_stim(2));
        env.wait_quiet();
        require_ok(a);
      end
    endcase
  endtask
endclass

// ABORT
// Requests already taken into the engine's output stage may still appear after the pulse, and
// the scoreboard allows the two that it can hold (STOP_SLACK).
class abort_test extends mxu_att_tb_test;
  string phase;  // queued, desc, stream, writes, between or fault

  function new(mxu_att_tb_env env, string name, string phase);
    super.new(env, name);
    this.phase = phase;
  endfunction

  task wait_until_taken(mxu_att_tb_cmd c, int limit = 2000);
    int start = env.cycle;
    while (c.accept_cycle < 0 && env.cycle - start < limit) env.wait_cycles(1);
    require(c.accept_cycle >= 0, $sformatf("%s never taken", c.show()));
  endtask

  // The pulse, with a command offered from the next cycle on
  task abort_and_offer(output mxu_att_tb_cmd next);
    env.abort();
    next = env.push(rand_stim(2));
    env.wait_cycles(1);
  endtask

  task body();
    mxu_att_tb_cmd a;
    mxu_att_tb_cmd next;
    mxu_att_tb_cmd queued[$];
    int requests;
    bit idle_abort = 1'b0;

    case (phase)
      "queued": begin
        env.cfg.random_latency(4, 30, 100);
        env.cfg.idle_hold = 300;
        env.reset(2);
        requests = env.lsu.requests;
        for (int n = 0; n < QUEUE_DEPTH; n++) queued.push_back(env.push(stim(8, 1'b1, 0, 0, 64)));
        wait_until_taken(queued[$]);
        require(env.lsu.requests == requests, "requests before i_mem_idle was high");
        abort_and_offer(next);
      end
      "desc": begin
        env.cfg.random_latency(40, 60, 100);
        a = env.push(stim(8, 1'b1, 0, 0, 128));
        void'(env.push(rand_stim(2)));
        while (a.reads == 0 && env.cycle < watchdog) env.wait_cycles(1);
        require(a.reads == 1 && a.outstanding == 1, "the abort missed the descriptor read");
        abort_and_offer(next);
      end
      "stream": begin
        env.cfg.random_latency(4, 30, 90);
        a = env.push(stim(8, 1'b1, 1, 0, 256));
        void'(env.push(rand_stim(2)));
        while (a.kv_reads < 40 && env.cycle < watchdog) env.wait_cycles(1);
        abort_and_offer(next);
      end
      "writes": begin
        env.cfg.random_latency(10, 40, 50);
        a = env.push(stim(8, 1'b1, 0, 0, 32));
        void'(env.push(rand_stim(2)));
        while (a.writes < 3 && env.cycle < watchdog) env.wait_cycles(1);
        abort_and_offer(next);
        require(a.writes < a.o_row_count(), "every O row was written before the abort");
      end
      "fault": begin
        env.cfg.random_latency(30, 60, 100);
        a = env.push(stim(8, 1'b1, 0, 0, 128));
        env.lsu.add_fault(edge_row(a, READ_K, 1'b0), 4'd5, 1'b1);
        void'(env.push(rand_stim(2)));
        while (!(a.read_fault && a.outstanding > 2) && env.cycle < watchdog) env.wait_cycles(1);
        require(a.read_fault && a.outstanding > 2, "no fault drain to abort");
        abort_and_offer(next);
      end
      default: begin
        env.cfg.random_latency(4, 30, 90);
        // with nothing in the engine
        a = env.push(rand_stim(2));
        env.wait_quiet();
        env.abort();
        next = env.push(rand_stim(2));
        env.wait_quiet();
        require_ok(next);
        require(env.sb.status_count[DONE_ABORTED] == 0, "an abort of an empty engine reported");

        // right after a report, with the next command in the engine
        a = env.push(stim(8, 1'b1, 0, 0, 48));
        void'(env.push(stim(8, 1'b1, 0, 0, 64)));
        while (a.report_cycle < 0 && env.cycle < watchdog) env.wait_cycles(1);
        abort_and_offer(next);
      end
    endcase

    env.wait_quiet();
    require(aborted_reports() > 0, "no command was aborted");
    require(aborted_reports() == env.sb.status_count[DONE_ABORTED],
            $sformatf("%0d ABORTED reports, %0d expected", env.sb.status_count[DONE_ABORTED],
                      aborted_reports()));
    require(next.accept_cycle == env.abort_ready_cycle,
            $sformatf("command offered through the abort taken in cycle %0d, o_cmd_ready rose in cycle %0d",
                      next.accept_cycle, env.abort_ready_cycle));
    require_ok(next);
  endtask
endclass

// FAULTS
// After a faulted read response the requests of the command already in the engine's output
// stage may still appear, and the scoreboard allows the two that it can hold (STOP_SLACK).
class faults_edge_test extends mxu_att_tb_test;
  bit last;

  function new(mxu_att_tb_env env, string name, bit last);
    super.new(env, name);
    this.last = last;
  endfunction

  task body();
    request_stream_e streams[5] = '{READ_DESC, READ_Q, READ_BT, READ_K, READ_V};
    mxu_att_tb_cmd cmds[$];
    addr_t rows[$];
    cause_t causes[$];
    env.cfg.random_latency(4, 30, 85);
    foreach (streams[n]) begin
      // more than 16 pages, so the block table spans two rows
      mxu_att_tb_stim st = stim($urandom_range(8, 1), 1'($urandom), 0, $urandom_range(40, 0));
      mxu_att_tb_cmd c;
      st.end_token = st.start_token + 280 + $urandom_range(60, 0);
      c = env.push(st);
      rows.push_back(edge_row(c, streams[n], last));
      causes.push_back(cause_t'($urandom_range(15, 1)));
      env.lsu.add_fault(rows[$], causes[$], 1'b1);
      cmds.push_back(c);
      void'(env.push(rand_stim(2)));
    end
    env.wait_quiet();
    foreach (cmds[n]) begin
      att_done_t want = done_report(cmds[n].id, DONE_FAULT, causes[n], streams[n], '0, rows[n]);
      require(cmds[n].seen == want, $sformatf("%s %s row fault: expected %s, seen %s",
                                              last ? "last" : "first", STREAM_NAME[streams[n]],
                                              show_done(want), show_done(cmds[n].seen)));
      require(cmds[n].writes == 0, "O written after a read fault");
      require_ok(env.pushed[cmds[n].number+1]);
    end
  endtask
endclass

class faults_multi_test extends mxu_att_tb_test;
  function new(mxu_att_tb_env env);
    super.new(env, "faults_multi");
  endfunction

  task body();
    mxu_att_tb_cmd c;
    mxu_att_tb_cmd early;
    mxu_att_tb_cmd ahead;
    env.cfg.random_latency(4, 30, 85);

    // Q, then K and V of later tokens: the Q row goes out first
    early = env.push(stim(6, 1'b1, 0, 3, 60));
    env.lsu.add_fault(token_row(early, 1'b0, 8, 1), 4'd2, 1'b1);
    env.lsu.add_fault(token_row(early, 1'b1, 5), 4'd4, 1'b1);
    env.lsu.add_fault(edge_row(early, READ_Q, 1'b1), 4'd7, 1'b1);
    void'(env.push(rand_stim(2)));

    // V of block 0 and K of block 1: K of block 1 goes out ahead of V of block 0
    ahead = env.push(stim(8, 1'b1, 0, 0, 48));
    env.lsu.add_fault(token_row(ahead, 1'b1, 0), 4'd6, 1'b1);
    env.lsu.add_fault(token_row(ahead, 1'b0, 16), 4'd8, 1'b1);
    void'(env.push(rand_stim(2)));

    env.wait_quiet();
    require(early.seen.status == DONE_FAULT && early.seen.stream == READ_Q && early.seen.cause == 4'd7,
            $sformatf("Q, K and V faults reported as %s", show_done(early.seen)));
    require(ahead.seen.status == DONE_FAULT && ahead.seen.stream == READ_K &&
            ahead.seen.addr == token_row(ahead, 1'b0, 16),
            $sformatf("faults of V block 0 and K block 1 reported as %s", show_done(ahead.seen)));
    foreach (env.pushed[n]) begin
      require(env.pushed[n].writes == 0 || env.pushed[n].seen.status == DONE_OK, "O written after a read fault");
    end
    require_ok(env.pushed[1]);
    require_ok(env.pushed[3]);
  endtask
endclass

class faults_write_test extends mxu_att_tb_test;
  function new(mxu_att_tb_env env);
    super.new(env, "faults_write");
  endfunction

  task body();
    mxu_att_tb_cmd c[2];
    int first[2] = '{7, 2};
    int second[2] = '{30, 9};
    env.cfg.random_latency(4, 30, 70);
    for (int n = 0; n < 2; n++) begin
      mxu_att_tb_stim st = stim(8, 1'b1, 0, 5, 40);
      st.out_bf16 = n[0];
      c[n] = env.push(st);
      env.lsu.add_fault(c[n].o_row_addr(second[n]), 4'd11, 1'b1);
      env.lsu.add_fault(c[n].o_row_addr(first[n]), 4'd12, 1'b1);
      void'(env.push(rand_stim(2)));
    end
    env.wait_quiet();
    for (int n = 0; n < 2; n++) begin
      require(c[n].seen.status == DONE_FAULT && c[n].seen.stream == WRITE_O &&
              c[n].seen.addr == c[n].o_row_addr(first[n]) && c[n].seen.cause == 4'd12,
              $sformatf("two O write faults reported as %s", show_done(c[n].seen)));
      require(c[n].o_seen.size() == c[n].o_row_count(),
              $sformatf("%0d of %0d O rows written", c[n].o_seen.size(), c[n].o_row_count()));
      require_ok(env.pushed[c[n].number+1]);
    end
  endtask
endclass

// A fault of one command while the next one has its first reads out
class faults_prefetch_test extends mxu_att_tb_test;
  function new(mxu_att_tb_env env);
    super.new(env, "faults_prefetch");
  endfunction

  task body();
    mxu_att_tb_cmd a[3];
    mxu_att_tb_cmd b[3];
    env.cfg.random_latency(4, 30, 90);

    // a K row in the middle of the first command
    a[0] = env.push(stim(8, 1'b1, 2, 0, 320));
    b[0] = env.push(stim(8, 1'b1, 0, 7, 60));
    env.lsu.add_fault(token_row(a[0], 1'b0, 160), 4'd1, 1'b1);

    // its last V row, after the next command's first reads
    a[1] = env.push(stim(8, 1'b1, 2, 0, 320));
    b[1] = env.push(stim(8, 1'b1, 1, 0, 100));
    env.lsu.add_fault(edge_row(a[1], READ_V, 1'b1), 4'd9, 1'b1);

    // the next command's own Q row while the first one streams
    a[2] = env.push(stim(8, 1'b1, 2, 0, 320));
    b[2] = env.push(stim(8, 1'b1, 0, 0, 48));
    env.lsu.add_fault(edge_row(b[2], READ_Q, 1'b0), 4'd13, 1'b1);
    void'(env.push(rand_stim(2)));

    env.wait_quiet();
    require(a[0].seen.status == DONE_FAULT && a[0].seen.stream == READ_K, "K fault not reported");
    require(a[1].seen.status == DONE_FAULT && a[1].seen.stream == READ_V, "V fault not reported");
    require(b[1].first_req_cycle >= 0 && b[1].first_req_cycle < a[1].fault_cycle,
            $sformatf("the next command's first request in cycle %0d, the fault in cycle %0d",
                      b[1].first_req_cycle, a[1].fault_cycle));
    require(b[2].seen.status == DONE_FAULT && b[2].seen.stream == READ_Q, "Q fault not reported");
    require_ok(b[0]);
    require_ok(b[1]);
    require_ok(a[2]);
    require_ok(env.pushed[$]);
  endtask
endclass

// DESCRIPTOR CHECK BOUNDS
// Each rule at its boundary, the failing value next to the passing one, each erroneous
// command followed by a valid one.
typedef struct {
  string name;
  int    cause;  // 0 for a command that passes
} bound_case_t;

class errors_bounds_test extends mxu_att_tb_test;
  function new(mxu_att_tb_env env);
    super.new(env, "errors_bounds");
  endfunction

  // The stimulus of a case that needs its own shape, else a small default one
  function mxu_att_tb_stim shape(string name);
    mxu_att_tb_stim st = stim($urandom_range(8, 1), 1'($urandom), 0, $urandom_range(20, 0));
    st.end_token = st.start_token + $urandom_range(40, 1);
    case (name)
      "g1": st.g = 1;
      "g8": st.g = 8;
      "d64": st.d128 = 1'b0;
      "d128": st.d128 = 1'b1;
      "formats1": begin
        st.q_e5m2 = 1'b1;
        st.k_e5m2 = 1'b1;
        st.v_e5m2 = 1'b1;
      end
      "page4": begin
        st.page_code = 4;
        st.start_token = 250;
        st.end_token = 270;
      end
      "shift6", "shift63": begin
        st.page_shift = name == "shift6" ? 6 : 63;
        st.start_token = 3;
        st.end_token = 14;
      end
      "range1": st.end_token = st.start_token + 1;
      "range_sign": begin
        st.start_token = 32'h7FFF_FFF8;
        st.end_token = 32'h8000_0008;
      end
      "range_top": begin
        st.start_token = 32'hFFFF_FFF0;
        st.end_token = 32'hFFFF_FFFF;
      end
      // one token, because tokens of a page share their rows at stride 0
      "stride0": begin
        st.stride = 0;
        st.end_token = st.start_token + 1;
      end
      "stride64": begin
        st.stride = 64;
        st.d128 = 1'b0;
      end
      "fence": st.fence = 1'b1;
      default: ;
    endcase
    return st;
  endfunction

  // Breaks the descriptor or moves the command's address for one case
  function void mutate(mxu_att_tb_cmd c, string name);
    descriptor_t d = c.desc;
    case (name)
      "desc_addr1": c.desc_addr += 1;
      "desc_addr32": c.desc_addr += 32;
      "desc_addr63": c.desc_addr += 63;
      "g0": d.cfg.g = 0;
      "g9": d.cfg.g = 9;
      "g15": d.cfg.g = 15;
      "d2": d.cfg.d_code = 2;
      "d3": d.cfg.d_code = 3;
      "q_fmt2": d.cfg.q_fmt = 2;
      "k_fmt3": d.cfg.k_fmt = 3;
      "v_fmt2": d.cfg.v_fmt = 2;
      "page5": d.cfg.page_code = 5;
      "page7": d.cfg.page_code = 7;
      "shift5": d.cfg.page_shift = 5;
      "shift0": d.cfg.page_shift = 0;
      "range0": d.end_token = d.start_token;
      // end - 1 wraps to a valid range of 2^32 tokens when start is 0
      "range_below": begin
        if (d.start_token == 0) d.start_token = 1;
        d.end_token = d.start_token - 1;
      end
      "range_wrap": begin
        d.start_token = 32'h8000_0000;
        d.end_token = 32'h7FFF_FFFF;
      end
      "q_align": d.q_addr += 1;
      "o_align": d.o_addr += 32;
      "k_align": d.k_base += 4;
      "v_align": d.v_base += 8;
      "bt_align2": d.bt_addr += 2;
      "bt_align1": d.bt_addr += 1;
      "stride32": d.token_stride = 32;
      "stride65": d.token_stride = 65;
      "reserved23": d.cfg.reserved = 9'h001;
      "reserved31": d.cfg.reserved = 9'h100;
      "score_inf": d.score_scale = 32'h7F80_0000;
      "score_minus_inf": d.score_scale = 32'hFF80_0000;
      "score_nan": d.score_scale = 32'h7FC0_0000;
      "score_snan": d.score_scale = 32'h7F80_0001;
      "score_max": d.score_scale = 32'h7F7F_FFFF;
      "score_minus_max": d.score_scale = 32'hFF7F_FFFF;
      "out_2_126": d.out_scale = 32'h7E80_0000;
      "out_minus_2_126": d.out_scale = 32'hFE80_0000;
      "out_below": d.out_scale = 32'h7E7F_FFFF;
      "out_minus_below": d.out_scale = 32'hFE7F_FFFF;
      "out_inf": d.out_scale = 32'h7F80_0000;
      "out_nan": d.out_scale = 32'hFFC0_0000;
      "out_tiny": d.out_scale = 32'h0000_0001;
      // two rules broken, the first in table order wins
      "first_g_d": begin
        d.cfg.g = 0;
        d.cfg.d_code = 3;
      end
      "first_format_page": begin
        d.cfg.k_fmt = 3;
        d.cfg.page_code = 6;
      end
      "first_shift_range": begin
        d.cfg.page_shift = 5;
        d.end_token = d.start_token;
      end
      "first_align_stride": begin
        d.v_base += 16;
        d.token_stride = 96;
      end
      "first_reserved_score": begin
        d.cfg.reserved = 9'h010;
        d.score_scale = 32'h7F80_0000;
      end
      "first_score_out": begin
        d.score_scale = 32'hFFC0_0000;
        d.out_scale = 32'h7F80_0000;
      end
      "first_desc_addr_g": begin
        d.cfg.g = 0;
        c.desc_addr += 8;
      end
      default: ;
    endcase
    if (c.desc != d) patch_desc(c, d);
  endfunction

  task body();
    bound_case_t cases[$] = '{
        '{"desc_addr1", 1}, '{"desc_addr32", 1}, '{"desc_addr63", 1}, '{"aligned", 0},
        '{"g0", 2}, '{"g1", 0}, '{"g8", 0}, '{"g9", 2}, '{"g15", 2},
        '{"d64", 0}, '{"d128", 0}, '{"d2", 3}, '{"d3", 3},
        '{"formats1", 0}, '{"q_fmt2", 4}, '{"k_fmt3", 4}, '{"v_fmt2", 4},
        '{"page4", 0}, '{"page5", 5}, '{"page7", 5},
        '{"shift0", 6}, '{"shift5", 6}, '{"shift6", 0}, '{"shift63", 0},
        '{"range0", 7}, '{"range_below", 7}, '{"range_wrap", 7}, '{"range1", 0},
        '{"range_sign", 0}, '{"range_top", 0},
        '{"q_align", 8}, '{"o_align", 8}, '{"k_align", 8}, '{"v_align", 8},
        '{"bt_align2", 8}, '{"bt_align1", 8},
        '{"stride32", 9}, '{"stride65", 9}, '{"stride0", 0}, '{"stride64", 0},
        '{"reserved23", 10}, '{"reserved31", 10}, '{"fence", 0},
        '{"score_inf", 11}, '{"score_minus_inf", 11}, '{"score_nan", 11}, '{"score_snan", 11},
        '{"score_max", 0}, '{"score_minus_max", 0},
        '{"out_2_126", 12}, '{"out_minus_2_126", 12}, '{"out_inf", 12}, '{"out_nan", 12},
        '{"out_below", 0}, '{"out_minus_below", 0}, '{"out_tiny", 0},
        '{"first_g_d", 2}, '{"first_format_page", 4}, '{"first_shift_range", 6},
        '{"first_align_stride", 8}, '{"first_reserved_score", 10}, '{"first_score_out", 11},
        '{"first_desc_addr_g", 1}};
    mxu_att_tb_cmd cmds[$];
    mxu_att_tb_cmd running;
    mxu_att_tb_cmd behind;
    int errors = 0;
    env.cfg.random_latency(4, 30, 85);

    foreach (cases[n]) begin
      mxu_att_tb_stim st = shape(cases[n].name);
      mxu_att_tb_cmd c;
      st.label = cases[n].name;
      if (cases[n].name inside {"score_max", "score_minus_max"}) st.auto_score_scale = 1'b0;
      c = env.push(st);
      mutate(c, cases[n].name);
      cmds.push_back(c);
      if (cases[n].cause != 0) begin
        errors++;
        void'(env.push(rand_stim(1)));
      end
    end

    // an erroneous command read ahead while a long one streams
    running = env.push(stim(8, 1'b1, 1, 0, 320));
    behind = env.push(rand_stim(1));
    mutate(behind, "g9");
    errors++;
    void'(env.push(rand_stim(1)));
    env.wait_quiet();

    foreach (cases[n]) begin
      mxu_att_tb_cmd c = cmds[n];
      if (cases[n].cause == 0) begin
        require(c.seen.status == DONE_OK, $sformatf("%s: reported %s, OK expected", cases[n].name,
                                                     show_done(c.seen)));
      end else begin
        require(c.seen.status == DONE_ERROR && int'(c.seen.cause) == cases[n].cause &&
                c.seen.addr == c.desc_addr,
                $sformatf("%s: reported %s, ERROR cause %0d expected", cases[n].name,
                          show_done(c.seen), cases[n].cause));
        require(c.reads == (c.desc_addr[5:0] == 0 ? 1 : 0) && c.writes == 0,
                $sformatf("%s: %0d reads and %0d writes", cases[n].name, c.reads, c.writes));
        require_ok(env.pushed[c.number+1]);
      end
    end
    require_ok(running);
    require(behind.seen.status == DONE_ERROR && behind.seen.cause == ERROR_G && behind.reads == 1,
            $sformatf("erroneous command behind a long one: %s after %0d reads", show_done(behind.seen),
                      behind.reads));
    require(behind.first_req_cycle >= 0 && behind.first_req_cycle < running.report_cycle,
            $sformatf("the erroneous command's descriptor read in cycle %0d, the one ahead reported in cycle %0d",
                      behind.first_req_cycle, running.report_cycle));
    require(env.sb.status_count[DONE_ERROR] == errors,
            $sformatf("%0d ERROR reports, %0d expected", env.sb.status_count[DONE_ERROR], errors));
  endtask
endclass
