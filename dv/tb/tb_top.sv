// Top-level testbench: clock, reset, the matrix unit and the selected test.
module tb_top;
  import mxu_pkg::*;
  import mxu_tb_pkg::*;
  import mxu_tb_tests_pkg::*;


  logic clk = 1'b0;
  always #5 clk = ~clk;

  mxu_tb_if bus (.clk(clk));

  mxu_top u_dut (
      .i_clk          (clk),
      .i_rst_n        (bus.rst_n),
      .i_uop_valid    (bus.uop_valid),
      .o_uop_ready    (bus.uop_ready),
      .i_uop          (bus.uop),
      .i_flush        (bus.flush),
      .o_issued_valid (bus.issued_valid),
      .o_issued_id    (bus.issued_id),
      .o_done_valid   (bus.done_valid),
      .o_done         (bus.done),
      .o_trap_valid   (bus.trap_valid),
      .o_trap_id      (bus.trap_id),
      .o_result_valid (bus.result_valid),
      .o_result       (bus.result),
      .o_idle         (bus.idle),
      .o_mem_req_valid(bus.mem_req_valid),
      .i_mem_req_ready(bus.mem_req_ready),
      .o_mem_req      (bus.mem_req),
      .i_mem_rsp_valid(bus.mem_rsp_valid),
      .i_mem_rsp      (bus.mem_rsp),
      .i_mem_idle     (bus.mem_idle)
  );

  mxu_tb_env  env;
  mxu_tb_test test;
  string      test_name;
  int         seed;
  int         watchdog;

  function automatic string one_line(string text);
    string line = text;
    foreach (line[n]) if (line[n] == "\n") line[n] = " ";
    return line;
  endfunction

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke_int8";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = 200000;
    void'($urandom(seed));

    env = new(bus);
    env.trace = $test$plusargs("TRACE");
    test = make_test(env, test_name);
    if (test == null) test = mxu_tb_fp_tests_pkg::make_test(env, test_name);
    if (test == null) test = mxu_tb_csr_tests_pkg::make_test(env, test_name);
    if (test == null) test = mxu_tb_replay_tests_pkg::make_test(env, test_name);
    if (test == null) test = mxu_tb_order_tests_pkg::make_test(env, test_name);
    if (test == null) test = mxu_tb_cover_tests_pkg::make_test(env, test_name);
    if (test == null) test = mxu_tb_crand_tests_pkg::make_test(env, test_name);
    if (test == null) test = mxu_tb_drain_tests_pkg::make_test(env, test_name);
    if (test == null) test = mxu_tb_reset_tests_pkg::make_test(env, test_name);
    if (test == null) begin
      $display("RESULT: FAIL %s unknown test", test_name);
      $fatal(1, "unknown test");
    end else begin
      $display("test %s seed %0d", test_name, seed);
    end

    fork
      env.run();
    join_none
    fork
      test.run();
      begin
        while (env.cycle < watchdog) @(env.tick);
        env.error($sformatf("watchdog expired after %0d cycles", watchdog));
      end
      begin
        while (env.sb.errors < 20) @(env.tick);
      end
    join_any

    $display("cycles %0d, issued %0d, done reports %0d, results %0d, traps %0d, rows compared %0d",
             env.cycle, env.sb.issues, env.sb.dones, env.sb.results, env.sb.traps,
             env.sb.compared_rows);
    if (env.sb.errors == 0) begin
      $display("RESULT: PASS %s", test_name);
      $finish;
    end else begin
      $display("RESULT: FAIL %s %s", test_name, one_line(env.sb.first_error));
      $fatal(1, "test failed");
    end
  end

endmodule
