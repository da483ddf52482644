// TEST BASE
virtual class mxu_att_tb_test;
  mxu_att_tb_env env;
  string name;
  int watchdog = 60000;

  function new(mxu_att_tb_env env, string name);
    this.env  = env;
    this.name = name;
  endfunction

  pure virtual task body();

  task run();
    env.wait_cycles(6);
    body();
    env.wait_quiet();
    closing_checks();
  endtask

  function void require(bit condition, string message);
    if (!condition) env.error({name, ": ", message});
  endfunction

  function void figure(string label, real value, string unit);
    $display("FIGURE %s %s: %0.2f %s", name, label, value, unit);
  endfunction

  // Every command got its report unless a reset cut it off, and something was compared.
  function void closing_checks();
    int unreported = 0;
    foreach (env.pushed[n]) if (!env.pushed[n].cut && env.pushed[n].report_cycle < 0) unreported++;
    require(unreported == 0, $sformatf("%0d commands without a report", unreported));
    require(env.sb.reports > 0, "no done report was checked");
  endfunction

  // STIMULUS HELPERS
  function mxu_att_tb_stim stim(int g = 8, bit d128 = 1'b1, int page_code = 0,
                                int unsigned start_token = 0, int unsigned end_token = 16);
    mxu_att_tb_stim st = new();
    st.g           = g;
    st.d128        = d128;
    st.page_code   = page_code;
    st.start_token = start_token;
    st.end_token   = end_token;
    return st;
  endfunction

  function void rand_formats(mxu_att_tb_stim st);
    st.q_e5m2   = 1'($urandom);
    st.k_e5m2   = 1'($urandom);
    st.v_e5m2   = 1'($urandom);
    st.out_bf16 = 1'($urandom);
  endfunction

  // A small command of random shape, at most `blocks` blocks
  function mxu_att_tb_stim rand_stim(int blocks = 4);
    mxu_att_tb_stim st = stim($urandom_range(8, 1), 1'($urandom), $urandom_range(4, 0));
    int unsigned length = $urandom_range(blocks * 16, 1);
    st.start_token = $urandom_range(600, 0);
    if ($urandom_range(3, 0) == 0) st.start_token = st.start_token & ~32'hF;
    st.end_token = st.start_token + length;
    rand_formats(st);
    st.subnormal_pct = $urandom_range(1, 0) != 0 ? 0 : $urandom_range(20, 1);
    return st;
  endfunction

  // A faulting row of the command, from the rows it reads
  function addr_t pick_row(mxu_att_tb_cmd c, request_stream_e want, bit any_stream = 1'b0);
    mxu_att_tb_cmd probe = c.copy(0, 0);
    addr_t rows[$];
    probe.map_reads(env.mem);
    foreach (probe.streams_of[a]) if (any_stream || probe.stream_of(a) == want) rows.push_back(a);
    if (rows.size() == 0) return c.desc_addr;
    return rows[$urandom_range(rows.size() - 1, 0)];
  endfunction

  function void require_ok(mxu_att_tb_cmd c);
    require(c.report_cycle >= 0 && c.seen.status == DONE_OK && c.exp_status == DONE_OK,
            $sformatf("%s did not report OK", c.show()));
  endfunction

  function int latency(mxu_att_tb_cmd c);
    return c.report_cycle - c.accept_cycle;
  endfunction

  // Rewrites the descriptor of a command that has not been offered yet
  function void patch_desc(mxu_att_tb_cmd c, descriptor_t desc);
    env.mem.write_row(c.desc_addr, row_data_t'(desc));
    c.desc = desc;
  endfunction

  // First or last row of a stream in the order the command requests it
  function addr_t edge_row(mxu_att_tb_cmd c, request_stream_e want, bit last);
    mxu_att_tb_cmd probe = c.copy(0, 0);
    addr_t pick = c.desc_addr;
    longint best = 0;
    bit found = 1'b0;
    if (want == READ_DESC) return c.desc_addr;
    probe.map_reads(env.mem);
    foreach (probe.streams_of[a]) begin
      longint key = probe.order_key[a];
      if (probe.stream_of(a) != want) continue;
      if (!found || (last ? key > best : key < best)) begin
        found = 1'b1;
        best  = key;
        pick  = a;
      end
    end
    return pick;
  endfunction

  // Row of token t, half h, of the K (v = 0) or V cache of a command
  function addr_t token_row(mxu_att_tb_cmd c, bit v, int unsigned t, int h = 0);
    return c.kv_row(env.mem, v ? c.desc.v_base : c.desc.k_base, t, h);
  endfunction

  function int aborted_reports();
    int count = 0;
    foreach (env.pushed[n]) begin
      if (env.pushed[n].aborted && env.pushed[n].report_cycle > env.pushed[n].abort_cycle) count++;
    end
    return count;
  endfunction

  // Every output of the engine is known. Verilator keeps two states, so there the reset
  // values are checked instead.
  function bit outputs_known();
    return !$isunknown({env.s_cmd_ready, env.s_done_valid, env.s_done, env.s_idle, env.s_reg_ready,
                        env.s_reg_rvalid, env.s_reg_rdata, env.s_req_valid, env.s_req});
  endfunction
endclass

// ONE BLOCK
class one_block_test extends mxu_att_tb_test;
  function new(mxu_att_tb_env env);
    super.new(env, "one_block");
  endfunction

  task body();
    mxu_att_tb_cmd c;
    env.cfg.fixed_latency(4);
    c = env.push(stim(8, 1'b1, 0, 0, 16));
    env.wait_quiet();
    require_ok(c);
    require(env.sb.o_rows_checked == 64, $sformatf("%0d O rows checked, 64 expected",
                                                   env.sb.o_rows_checked));
    figure("latency", latency(c), "cycles");
    require(latency(c) <= LATENCY_ONE_BLOCK_MAX,
            $sformatf("one block took %0d cycles from acceptance to report, %0d allowed",
                      latency(c), LATENCY_ONE_BLOCK_MAX));
  endtask
endclass

// MANY BLOCKS, every page size
class many_blocks_test extends mxu_att_tb_test;
  function new(mxu_att_tb_env env);
    super.new(env, "many_blocks");
  endfunction

  task body();
    mxu_att_tb_cmd cmds[$];
    longint unsigned kv_bytes = 0;
    int first_accept;
    env.cfg.random_latency(4, 30, 85);
    for (int code = 0; code <= 4; code++) begin
      int per_page = 16 << code;
      int pages = code < 3 ? 4 : 2;
      mxu_att_tb_stim st = stim(8, code != 1 && code != 3, code);
      st.start_token = per_page * $urandom_range(3, 0);
      st.end_token = st.start_token + pages * per_page;
      st.label = $sformatf("page %0d, %0d pages, tokens [%0d, %0d)", per_page, pages,
                           st.start_token, st.end_token);
      cmds.push_back(env.push(st));
    end
    env.wait_quiet();
    foreach (cmds[n]) begin
      require_ok(cmds[n]);
      kv_bytes += 64 * cmds[n].kv_reads;
    end
    first_accept = cmds[0].accept_cycle;
    figure("K and V rate", real'(kv_bytes) / real'(cmds[$].report_cycle - first_accept), "B/cycle");
  endtask
endclass

// UNALIGNED START AND END
class unaligned_test extends mxu_att_tb_test;
  function new(mxu_att_tb_env env);
    super.new(env, "unaligned");
  endfunction

  task body();
    int unsigned ranges[6][3] = '{'{0, 3, 45}, '{1, 17, 31}, '{1, 5, 100}, '{4, 250, 270},
                                  '{0, 200, 213}, '{2, 61, 190}};
    mxu_att_tb_cmd cmds[$];
    env.cfg.random_latency(4, 30, 80);
    foreach (ranges[n]) begin
      mxu_att_tb_stim st = stim($urandom_range(8, 1), 1'($urandom), ranges[n][0], ranges[n][1],
                                ranges[n][2]);
      cmds.push_back(env.push(st));
    end
    env.wait_quiet();
    foreach (cmds[n]) require_ok(cmds[n]);
  endtask
endclass

// ONE TOKEN
class one_token_test extends mxu_att_tb_test;
  function new(mxu_att_tb_env env);
    super.new(env, "one_token");
  endfunction

  task body();
    int unsigned starts[6] = '{0, 15, 16, 255, 1000, 77};
    int codes[6] = '{0, 0, 1, 4, 0, 2};
    mxu_att_tb_cmd cmds[$];
    env.cfg.random_latency(4, 30, 80);
    foreach (starts[n]) begin
      mxu_att_tb_stim st = stim(n == 0 ? 8 : $urandom_range(8, 1), n % 2 == 0, codes[n],
                                starts[n], starts[n] + 1);
      rand_formats(st);
      cmds.push_back(env.push(st));
    end
    env.wait_quiet();
    foreach (cmds[n]) require_ok(cmds[n]);
  endtask
endclass

// WITHIN ONE PAGE
class within_page_test extends mxu_att_tb_test;
  function new(mxu_att_tb_env env);
    super.new(env, "within_page");
  endfunction

  task body();
    mxu_att_tb_cmd cmds[$];
    env.cfg.random_latency(4, 30, 80);
    cmds.push_back(env.push(stim(8, 1'b1, 4, 37, 200)));
    cmds.push_back(env.push(stim(6, 1'b0, 2, 70, 120)));
    cmds.push_back(env.push(stim(8, 1'b1, 3, 128 * 5 + 16, 128 * 5 + 128)));
    cmds.push_back(env.push(stim(3, 1'b1, 1, 33, 62)));
    env.wait_quiet();
    foreach (cmds[n]) require_ok(cmds[n]);
  endtask
endclass

// G SWEEP
class g_sweep_test extends mxu_att_tb_test;
  function new(mxu_att_tb_env env);
    super.new(env, "g_sweep");
  endfunction

  task body();
    mxu_att_tb_cmd cmds[$];
    env.cfg.random_latency(4, 30, 85);
    for (int g = 1; g <= 8; g++) begin
      mxu_att_tb_stim st = stim(g, 1'b1, $urandom_range(1, 0), $urandom_range(20, 0));
      st.end_token = st.start_token + 24 + $urandom_range(24, 0);
      cmds.push_back(env.push(st));
    end
    env.wait_quiet();
    foreach (cmds[n]) require_ok(cmds[n]);
  endtask
endclass

// D = 64
class d64_test extends mxu_att_tb_test;
  function new(mxu_att_tb_env env);
    super.new(env, "d64");
  endfunction

  task body();
    mxu_att_tb_cmd cmds[$];
    env.cfg.random_latency(4, 30, 85);
    cmds.push_back(env.push(stim(8, 1'b0, 0, 0, 16)));
    cmds.push_back(env.push(stim(8, 1'b0, 0, 0, 64)));
    cmds.push_back(env.push(stim(3, 1'b0, 1, 7, 90)));
    cmds.push_back(env.push(stim(5, 1'b0, 4, 100, 356)));
    cmds.push_back(env.push(stim(1, 1'b0, 2, 64, 65)));
    begin
      mxu_att_tb_stim st = stim(8, 1'b0, 0, 5, 40);
      st.out_bf16 = 1'b1;
      cmds.push_back(env.push(st));
    end
    env.wait_quiet();
    foreach (cmds[n]) require_ok(cmds[n]);
  endtask
endclass

// EVERY FORMAT
class formats_test extends mxu_att_tb_test;
  function new(mxu_att_tb_env env);
    super.new(env, "formats");
  endfunction

  task body();
    mxu_att_tb_cmd cmds[$];
    env.cfg.random_latency(4, 30, 85);
    for (int combo = 0; combo < 16; combo++) begin
      mxu_att_tb_stim st = stim($urandom_range(8, 1), combo % 3 != 0, $urandom_range(1, 0),
                                $urandom_range(30, 0));
      st.end_token     = st.start_token + $urandom_range(32, 8);
      st.q_e5m2        = combo[0];
      st.k_e5m2        = combo[1];
      st.v_e5m2        = combo[2];
      st.out_bf16      = combo[3];
      st.subnormal_pct = 25;
      // a wide exponent range reaches the E5M2 extremes too
      if (combo[0] && combo[1]) begin
        st.q_lo = -10;
        st.k_lo = -10;
      end
      if (combo[2]) begin
        st.v_lo = -12;
        st.v_hi = 10;
      end
      cmds.push_back(env.push(st));
    end
    env.wait_quiet();
    foreach (cmds[n]) require_ok(cmds[n]);
  endtask
endclass

// BACK TO BACK
class back_to_back_test extends mxu_att_tb_test;
  function new(mxu_att_tb_env env);
    super.new(env, "back_to_back");
  endfunction

  task body();
    env.cfg.random_latency(4, 30, 90);
    env.cfg.gap_pct = 0;
    for (int n = 0; n < 12; n++) void'(env.push(rand_stim(3)));
    env.wait_quiet();
    foreach (env.pushed[n]) require_ok(env.pushed[n]);
    require(env.full_cycles > 0, "the command queue was never full");
    require(env.sb.overlap_requests > 0, "no command sent a request before the one ahead of it reported");
  endtask
endclass

// SPECIAL VALUES
class specials_test extends mxu_att_tb_test;
  function new(mxu_att_tb_env env);
    super.new(env, "specials");
  endfunction

  function void inject(mxu_att_tb_stim st, inject_e kind, int unsigned index, int element,
                       logic [7:0] value);
    inject_t in;
    in.kind    = kind;
    in.index   = index;
    in.element = element;
    in.value   = value;
    st.injects.push_back(in);
  endfunction

  task body();
    mxu_att_tb_stim st;
    mxu_att_tb_cmd c;
    env.cfg.random_latency(4, 30, 85);

    // NaN in one Q row
    st = stim(8, 1'b1, 0, 0, 32);
    st.label = "NaN in Q row 2";
    inject(st, INJ_Q, 2, 17, fp8_nan(1'b0));
    void'(env.push(st));

    // infinity in a K row in range
    st = stim(4, 1'b1, 0, 3, 40);
    st.k_e5m2 = 1'b1;
    st.label = "infinity in K of token 20";
    inject(st, INJ_K, 20, 70, fp8_inf(1'b1, 1'b1));
    void'(env.push(st));

    // NaN in V element 5 of a token in range
    st = stim(8, 1'b0, 1, 10, 50);
    st.v_e5m2 = 1'b1;
    st.label = "NaN in V element 5 of token 33";
    inject(st, INJ_V, 33, 5, fp8_nan(1'b1));
    void'(env.push(st));

    // NaN in every masked token of the edge blocks, which are never read
    st = stim(8, 1'b1, 0, 5, 43);
    st.poison_masked = 1'b1;
    st.label = "NaN in masked tokens only";
    void'(env.push(st));

    // Stale NaN in the buffer slots under masked tokens of the next command
    st = stim(8, 1'b1, 0, 0, 48);
    st.label = "NaN in K and V of tokens 0..3 of each block";
    for (int t = 0; t < 48; t++) begin
      if (t % 16 < 4) begin
        inject(st, INJ_K, t, 3, fp8_nan(1'b0));
        inject(st, INJ_V, t, 9, fp8_nan(1'b0));
      end
    end
    void'(env.push(st));
    st = stim(8, 1'b1, 0, 4, 44);
    st.label = "tokens 0..3 of the first block masked after stale NaN";
    void'(env.push(st));

    // scores that leave the range of m: one row past 2^15, then every t infinite
    st = stim(8, 1'b1, 0, 0, 32);
    st.label = "|t| >= 2^15 in some rows";
    st.t_span = 100000.0;
    void'(env.push(st));
    st = stim(8, 1'b1, 0, 0, 16);
    st.label = "score_scale 2^127, every t infinite";
    st.auto_score_scale = 1'b0;
    st.score_scale = 32'h7F00_0000;
    void'(env.push(st));

    // outputs that round to infinity, in both output formats
    for (int format = 0; format < 2; format++) begin
      st = stim(8, 1'b1, 0, 0, 32);
      st.out_bf16 = format[0];
      st.label = $sformatf("out_scale 2^125 with large V, %s", st.out_bf16 ? "BF16" : "FP32");
      st.auto_out_scale = 1'b0;
      st.out_scale = 32'h7E00_0000;
      st.v_lo = 5;
      st.v_hi = 8;
      void'(env.push(st));
    end

    // l = 1/2 from one token whose t is 1 + 2^-12, and out_scale just below 2^126
    st = stim(8, 1'b1, 0, 9, 10);
    st.label = "l = 1/2, out_scale 0x7E7FFFFF, zero, tiny and large V";
    st.q_lo = -20;
    st.q_hi = -20;
    st.k_lo = -20;
    st.k_hi = -20;
    st.peak_pct = 0;
    st.auto_score_scale = 1'b0;
    st.score_scale = 32'h3F80_0000;
    st.auto_out_scale = 1'b0;
    st.out_scale = 32'h7E7F_FFFF;
    for (int g = 0; g < 8; g++) begin
      for (int i = 0; i < 128; i++) inject(st, INJ_Q, g, i, 8'h00);
      inject(st, INJ_Q, g, 0, 8'h38);  // 1.0
      inject(st, INJ_Q, g, 1, 8'h08);  // 2^-6
    end
    for (int i = 0; i < 128; i++) begin
      inject(st, INJ_K, 9, i, 8'h00);
      // tiny, zero, 1.0 (near 2^126 out) and 4.0 (rounds to infinity)
      case (i % 8)
        1, 3: inject(st, INJ_V, 9, i, 8'h01);
        5: inject(st, INJ_V, 9, i, 8'h38);
        7: inject(st, INJ_V, 9, i, 8'h48);
        2, 6: inject(st, INJ_V, 9, i, 8'h80);
        default: inject(st, INJ_V, 9, i, 8'h00);
      endcase
    end
    inject(st, INJ_K, 9, 0, 8'h38);
    inject(st, INJ_K, 9, 1, 8'h08);
    void'(env.push(st));

    env.wait_quiet();
    require(env.sb.flags_seen[INVALID_BIT], "no command expected the invalid flag");
    require(env.sb.flags_seen[RANGE_BIT], "no command expected the range flag");
    require(env.sb.flags_seen[OVERFLOW_BIT], "no command expected the overflow flag");
    foreach (env.pushed[n]) require_ok(env.pushed[n]);
    c = env.pushed[3];
    require(c.exp_flags == 0, "NaN in masked tokens changed the expected flags");
    c = env.pushed[$];
    require(env.sb.model.l_bits[0] == 32'h3F00_0000, $sformatf("the l = 1/2 case gives l = 0x%08h",
                                                                env.sb.model.l_bits[0]));
  endtask
endclass

// REGISTERS
class regs_test extends mxu_att_tb_test;
  function new(mxu_att_tb_env env);
    super.new(env, "regs");
  endfunction

  // Every read is compared with the register model inside the scoreboard.
  task read_all();
    logic [REG_W-1:0] data;
    for (int a = 0; a <= 'h2C; a += 4) env.reg_read(8'(a), data);
  endtask

  task body();
    logic [REG_W-1:0] data;
    logic [REG_ADDR_W-1:0] unlisted[4] = '{8'h30, 8'h40, 8'h80, 8'hFC};
    mxu_att_tb_stim st;
    mxu_att_tb_cmd c;
    env.cfg.random_latency(4, 20, 85);

    // reset values, unlisted addresses, ignored address bits and read-only registers
    read_all();
    foreach (unlisted[n]) env.reg_read(unlisted[n], data);
    env.reg_read(8'h01, data);
    env.reg_read(8'h07, data);
    require(data == CAPS_RESET, $sformatf("CAPS at 0x07 read 0x%08h", data));
    env.reg_write(ID_OFFSET, '1);
    env.reg_write(CAPS_OFFSET, '0);
    env.reg_write(STATUS_OFFSET, '1);
    env.reg_write(8'h44, '1);
    read_all();

    // GATE_EN alone is writable
    env.reg_write(CTRL_OFFSET, '1);
    env.reg_read(CTRL_OFFSET, data);
    require(data == 32'd1 << GATE_EN_BIT, $sformatf("CTRL read 0x%08h after writing all ones", data));
    env.reg_write(CTRL_OFFSET, 32'h0);
    env.reg_read(CTRL_OFFSET, data);
    env.reg_write(CTRL_OFFSET, 32'h1);

    // reports of every status
    for (int n = 0; n < 3; n++) void'(env.push(rand_stim(2)));
    st = stim(8, 1'b1, 0, 0, 16);
    st.error_cause = int'(ERROR_G);
    void'(env.push(st));
    st = stim(8, 1'b1, 0, 0, 16);
    st.error_cause = int'(ERROR_OUT_SCALE);
    void'(env.push(st));
    c = env.push(stim(4, 1'b1, 0, 0, 48));
    env.lsu.add_fault(pick_row(c, READ_K), 4'd9);
    env.wait_cycles(40);
    env.reg_read(STATUS_OFFSET, data);
    env.wait_quiet();
    read_all();

    // aborted commands
    env.drv.pause = 1'b1;
    for (int n = 0; n < 4; n++) void'(env.push(stim(8, 1'b1, 0, 0, 64)));
    env.drv.pause = 1'b0;
    env.wait_cycles(60);
    env.reg_read(STATUS_OFFSET, data);
    env.abort();
    env.wait_quiet();
    read_all();
    require(env.sb.cmd_count[DONE_OK] >= 3 && env.sb.cmd_count[DONE_ERROR] == 2 &&
            env.sb.cmd_count[DONE_FAULT] == 1 && env.sb.cmd_count[DONE_ABORTED] > 0,
            $sformatf("report counts OK %0d ERROR %0d FAULT %0d ABORTED %0d",
                      env.sb.cmd_count[0], env.sb.cmd_count[1], env.sb.cmd_count[2],
                      env.sb.cmd_count[3]));
    require(env.sb.kv_bytes != 0 && env.sb.busy_cycles != 0, "no K or V bytes or busy cycles counted");

    // each counter clears alone
    for (int a = 'h10; a <= 'h28; a += 4) begin
      env.reg_write(8'(a), $urandom);
      read_all();
    end
  endtask
endclass

// CLOCK GATING
class gating_test extends mxu_att_tb_test;
  function new(mxu_att_tb_env env);
    super.new(env, "gating");
  endfunction

  task body();
    mxu_att_tb_cmd first[$];
    mxu_att_tb_cmd second[$];
    mxu_att_tb_stim shapes[$];
    env.cfg.fixed_latency(5);
    shapes.push_back(stim(8, 1'b1, 0, 0, 16));
    shapes.push_back(stim(5, 1'b0, 1, 3, 70));
    shapes.push_back(stim(8, 1'b1, 2, 10, 100));
    shapes.push_back(stim(2, 1'b1, 0, 40, 41));

    for (int run = 0; run < 2; run++) begin
      env.reset(3);
      env.reg_write(CTRL_OFFSET, 32'(run));
      env.wait_cycles(10);
      foreach (shapes[n]) begin
        if (run == 0) first.push_back(env.push(shapes[n]));
        else second.push_back(env.repush(first[n]));
      end
      env.wait_quiet();
    end

    foreach (first[n]) begin
      require_ok(first[n]);
      require_ok(second[n]);
      require(latency(first[n]) == latency(second[n]),
              $sformatf("%s: %0d cycles from acceptance to report with GATE_EN 0, %0d with GATE_EN 1",
                        first[n].show(), latency(first[n]), latency(second[n])));
      require(first[n].accept_cycle - first[0].accept_cycle ==
              second[n].accept_cycle - second[0].accept_cycle,
              $sformatf("%s taken at a different offset with GATE_EN 1", first[n].show()));
    end
  endtask
endclass

// DESCRIPTOR ERRORS
class errors_test extends mxu_att_tb_test;
  function new(mxu_att_tb_env env);
    super.new(env, "errors");
  endfunction

  task body();
    env.cfg.random_latency(4, 30, 85);
    for (int cause = 1; cause <= 12; cause++) begin
      mxu_att_tb_stim st = rand_stim(2);
      st.error_cause = cause;
      void'(env.push(st));
      if (cause % 4 == 0) void'(env.push(rand_stim(2)));
    end
    env.wait_quiet();
    require(env.sb.status_count[DONE_ERROR] == 12, $sformatf("%0d ERROR reports, 12 expected",
                                                             env.sb.status_count[DONE_ERROR]));
  endtask
endclass

// FAULTS
class faults_test extends mxu_att_tb_test;
  function new(mxu_att_tb_env env);
    super.new(env, "faults");
  endfunction

  task body();
    request_stream_e streams[6] = '{READ_DESC, READ_Q, READ_BT, READ_K, READ_V, WRITE_O};
    env.cfg.random_latency(4, 30, 85);
    foreach (streams[n]) begin
      mxu_att_tb_cmd c = env.push(stim($urandom_range(8, 1), 1'($urandom), $urandom_range(1, 0),
                                       $urandom_range(40, 0), 60 + $urandom_range(40, 0)));
      cause_t cause = cause_t'($urandom_range(15, 1));
      if (streams[n] == READ_DESC) env.lsu.add_fault(c.desc_addr, cause);
      else if (streams[n] == WRITE_O) env.lsu.add_fault(c.desc.o_addr + 64 * $urandom_range(3, 0), cause);
      else env.lsu.add_fault(pick_row(c, streams[n]), cause);
      void'(env.push(rand_stim(2)));
    end
    env.wait_quiet();
    require(env.sb.status_count[DONE_FAULT] == 6, $sformatf("%0d FAULT reports, 6 expected",
                                                            env.sb.status_count[DONE_FAULT]));
  endtask
endclass

// RANDOM
class random_test extends mxu_att_tb_test;
  function new(mxu_att_tb_env env);
    super.new(env, "random");
    watchdog = 80000;
  endfunction

  function mxu_att_tb_cmd push_random();
    mxu_att_tb_stim st = rand_stim($urandom_range(1, 0) != 0 ? 2 : 6);
    mxu_att_tb_cmd c;
    int pick = $urandom_range(99, 0);
    if (pick < 10) st.error_cause = $urandom_range(12, 1);
    st.fence = $urandom_range(3, 0) == 0;
    st.wrap_bases = $urandom_range(9, 0) == 0;
    st.bt_unaligned = 1'($urandom);
    c = env.push(st);
    if (pick >= 10 && pick < 20) begin
      env.lsu.add_fault(pick_row(c, READ_K, 1'b1), cause_t'($urandom_range(15, 1)),
                        1'($urandom));
    end else if (pick >= 20 && pick < 24 && st.error_cause == 0) begin
      env.lsu.add_fault(c.desc.o_addr + 64 * $urandom_range(c.o_row_count() - 1, 0),
                        cause_t'($urandom_range(15, 1)));
    end
    return c;
  endfunction

  task body();
    logic [REG_W-1:0] data;
    int aborts = 0;
    void'($value$plusargs("ABORTS=%d", aborts));
    env.cfg.random_latency(4, 30, $urandom_range(100, 50));
    env.cfg.gap_pct = $urandom_range(60, 0);

    // random state before a reset that cuts commands in flight
    env.reg_write(CTRL_OFFSET, 32'($urandom));
    for (int n = 0; n < 3; n++) void'(push_random());
    env.wait_cycles($urandom_range(400, 20));
    env.drv.drop_commands();
    env.reset($urandom_range(3, 1));
    env.reg_write(CTRL_OFFSET, 32'($urandom));

    for (int n = 0; n < 24; n++) begin
      void'(push_random());
      if ($urandom_range(5, 0) == 0) env.wait_cycles($urandom_range(300, 1));
      if ($urandom_range(7, 0) == 0) env.reg_write(CTRL_OFFSET, 32'($urandom));
      if ($urandom_range(7, 0) == 0) env.reg_read(8'(4 * $urandom_range(11, 0)), data);
      if (aborts > 0 && $urandom_range(7, 0) == 0) begin
        env.wait_cycles($urandom_range(200, 1));
        env.abort();
        aborts--;
      end
    end
    env.wait_quiet();
    for (int a = 0; a <= 'h2C; a += 4) env.reg_read(8'(a), data);
  endtask
endclass

// LSU EDGES
// Latencies of 1 to 3 cycles, then latencies long enough that every tag is in use at once.
class lsu_edges_test extends mxu_att_tb_test;
  function new(mxu_att_tb_env env);
    super.new(env, "lsu_edges");
  endfunction

  task body();
    mxu_att_tb_cmd cmds[$];
    env.cfg.random_latency(1, 3, 70);
    for (int n = 0; n < 4; n++) cmds.push_back(env.push(rand_stim(3)));
    env.wait_quiet();
    env.cfg.random_latency(60, 90, 100);
    cmds.push_back(env.push(stim(8, 1'b1, 1, 0, 128)));
    env.wait_quiet();
    foreach (cmds[n]) require_ok(cmds[n]);
    require(env.lsu.max_open == TAGS,
            $sformatf("at most %0d requests outstanding, never all %0d tags", env.lsu.max_open,
                      TAGS));
  endtask
endclass
