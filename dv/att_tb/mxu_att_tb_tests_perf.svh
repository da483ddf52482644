// TARGETS
// Each prints "FIGURE name value" and fails below its target.
virtual class mxu_att_tb_target_test extends mxu_att_tb_test;
  function new(mxu_att_tb_env env, string name);
    super.new(env, name);
    watchdog = 100000;
  endfunction

  function void target(string label, real value, real limit, bit at_most, string unit);
    bit met = at_most ? value <= limit : value >= limit;
    $display("FIGURE %s %0.2f", label, value);
    require(met, $sformatf("%s %0.2f %s, target %s %0.2f", label, value, unit,
                           at_most ? "at most" : "at least", limit));
  endfunction

  function real kv_rate(mxu_att_tb_cmd first, mxu_att_tb_cmd last_cmd, longint kv_reads);
    int cycles = last_cmd.report_cycle - first.accept_cycle;
    return cycles > 0 ? real'(64 * kv_reads) / real'(cycles) : 0.0;
  endfunction

endclass

// ONE LONG COMMAND
class stream_test extends mxu_att_tb_target_test;
  bit d128;
  int page_code;

  function new(mxu_att_tb_env env, string name, bit d128, int page_code);
    super.new(env, name);
    this.d128 = d128;
    this.page_code = page_code;
  endfunction

  task body();
    mxu_att_tb_cmd c;
    env.cfg.random_latency(4, 30, 100);
    c = env.push(stim(8, d128, page_code, 0, 4096));
    env.wait_quiet(60000);
    require_ok(c);
    require(c.kv_reads == 2 * 4096 * (d128 ? 2 : 1), $sformatf("%0d K and V reads", c.kv_reads));
    target(name, kv_rate(c, c, c.kv_reads), STREAM_RATE_MIN, 1'b0, "B/cycle");
  endtask
endclass

// SIXTEEN COMMANDS BACK TO BACK
class back_to_back_16_test extends mxu_att_tb_target_test;
  function new(mxu_att_tb_env env);
    super.new(env, "back_to_back_16");
  endfunction

  task body();
    mxu_att_tb_cmd cmds[$];
    longint kv_reads = 0;
    env.cfg.random_latency(4, 30, 100);
    for (int n = 0; n < 16; n++) cmds.push_back(env.push(stim(8, 1'b1, 2, 0, 1024)));
    env.wait_quiet(90000);
    foreach (cmds[n]) begin
      require_ok(cmds[n]);
      kv_reads += cmds[n].kv_reads;
    end
    target(name, kv_rate(cmds[0], cmds[$], kv_reads), BACK_TO_BACK_RATE_MIN, 1'b0, "B/cycle");
  endtask
endclass

// ONE BLOCK
class latency_one_block_test extends mxu_att_tb_target_test;
  function new(mxu_att_tb_env env);
    super.new(env, "latency_one_block");
  endfunction

  task body();
    mxu_att_tb_cmd c128;
    mxu_att_tb_cmd c64;
    env.cfg.fixed_latency(4);
    c128 = env.push(stim(8, 1'b1, 0, 0, 16));
    env.wait_quiet();
    c64 = env.push(stim(8, 1'b0, 0, 0, 16));
    env.wait_quiet();
    require_ok(c128);
    require_ok(c64);
    target(name, latency(c128), LATENCY_ONE_BLOCK_MAX, 1'b1, "cycles");
    $display("FIGURE %s_d64 %0d", name, latency(c64));
  endtask
endclass

// DATA INDEPENDENCE
// The same shape with other values, each run from reset at a fixed LSU latency.
class data_independence_test extends mxu_att_tb_target_test;
  function new(mxu_att_tb_env env);
    super.new(env, "data_independence");
  endfunction

  function mxu_att_tb_stim shape(string variant);
    mxu_att_tb_stim st = stim(8, 1'b1, 1, 5, 108);
    st.stride = 192;
    st.page_shift = 14;
    st.bt_unaligned = 1'b0;
    st.label = variant;
    case (variant)
      "zeros": st.fill = FILL_ZERO;
      "nan": st.fill = FILL_NAN;
      "masked": st.poison_masked = 1'b1;
      default: ;
    endcase
    return st;
  endfunction

  task body();
    string variants[5] = '{"random", "zeros", "nan", "masked", "pages"};
    mxu_att_tb_cmd cmds[$];
    env.cfg.fixed_latency(6);
    foreach (variants[n]) begin
      env.reset(3);
      cmds.push_back(env.push(shape(variants[n])));
      env.wait_quiet();
    end
    foreach (cmds[n]) begin
      require_ok(cmds[n]);
      require(latency(cmds[n]) == latency(cmds[0]),
              $sformatf("%s took %0d cycles, %s %0d", variants[n], latency(cmds[n]), variants[0],
                        latency(cmds[0])));
    end
    require(cmds[2].exp_flags[INVALID_BIT], "the NaN variant expects no invalid flag");
    require(!cmds[3].exp_flags[INVALID_BIT], "NaN in masked tokens reached the expected flags");
    $display("FIGURE %s %0d", name, latency(cmds[0]));
  endtask
endclass
