interface mxu_att_tb_if (
    input logic clk
);
  import mxu_pkg::mem_req_t;
  import mxu_pkg::mem_rsp_t;
  import mxu_att_pkg::att_cmd_t;
  import mxu_att_pkg::att_done_t;
  import mxu_att_pkg::REG_ADDR_W;
  import mxu_att_pkg::REG_W;
  import mxu_att_spec_pkg::DONE_ERROR;
  import mxu_att_spec_pkg::DONE_FAULT;

  logic                  rst_n;
  logic                  scan_en = 1'b0;

  // COMMAND PORT
  logic                  cmd_valid;
  logic                  cmd_ready;
  att_cmd_t              cmd;
  logic                  abort;
  logic                  done_valid;
  att_done_t             done;
  logic                  idle;

  // REGISTER PORT
  logic                  reg_valid;
  logic                  reg_ready;
  logic                  reg_write;
  logic [REG_ADDR_W-1:0] reg_addr;
  logic [     REG_W-1:0] reg_wdata;
  logic                  reg_rvalid;
  logic [     REG_W-1:0] reg_rdata;

  // LSU PORT
  logic                  mem_req_valid;
  logic                  mem_req_ready;
  mem_req_t              mem_req;
  logic                  mem_rsp_valid;
  mem_rsp_t              mem_rsp;
  logic                  mem_idle;

  // The models see the values of the cycle that just ended and drive the next one.
  clocking cb @(posedge clk);
    default input #1step output #1;
    output rst_n;
    output scan_en;
    output cmd_valid;
    output cmd;
    output abort;
    output reg_valid;
    output reg_write;
    output reg_addr;
    output reg_wdata;
    output mem_req_ready;
    output mem_rsp_valid;
    output mem_rsp;
    output mem_idle;
    input cmd_ready;
    input done_valid;
    input done;
    input idle;
    input reg_ready;
    input reg_rvalid;
    input reg_rdata;
    input mem_req_valid;
    input mem_req;
  endclocking

  // PORT RULES
  int unsigned assert_failures = 0;

`ifndef SYNTHESIS
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_req_valid && !mem_req_ready |=> mem_req_valid && $stable(mem_req))
  else begin
    assert_failures++;
    $display("ERROR %t: LSU request withdrawn or changed before it was taken", $time);
  end

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |->
      !mem_req_valid && !cmd_ready && !reg_ready && !done_valid && !reg_rvalid)
  else begin
    assert_failures++;
    $display("ERROR %t: request, ready or report output high in reset", $time);
  end

  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({cmd_ready, done_valid, idle, reg_ready, reg_rvalid, mem_req_valid}))
  else begin
    assert_failures++;
    $display("ERROR %t: unknown value on a control output", $time);
  end

  // COVER POINTS
  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_valid && !cmd_ready);

  c_req_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) mem_req_valid && !mem_req_ready);

  c_req_with_rsp :
  cover property (@(posedge clk) disable iff (!rst_n)
      mem_req_valid && mem_req_ready && mem_rsp_valid);

  c_done_fault :
  cover property (@(posedge clk) disable iff (!rst_n) done_valid && done.status == DONE_FAULT);

  c_done_error :
  cover property (@(posedge clk) disable iff (!rst_n) done_valid && done.status == DONE_ERROR);

  c_abort_busy :
  cover property (@(posedge clk) disable iff (!rst_n) abort && !idle);
`endif

endinterface

// TESTBENCH TOP
module tb_att_top;
  import mxu_att_tb_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  mxu_att_tb_if bus (.clk(clk));

  mxu_att_top u_dut (
      .i_clk          (clk),
      .i_rst_n        (bus.rst_n),
      .i_scan_en      (bus.scan_en),
      .i_cmd_valid    (bus.cmd_valid),
      .o_cmd_ready    (bus.cmd_ready),
      .i_cmd          (bus.cmd),
      .i_abort        (bus.abort),
      .o_done_valid   (bus.done_valid),
      .o_done         (bus.done),
      .o_idle         (bus.idle),
      .i_reg_valid    (bus.reg_valid),
      .o_reg_ready    (bus.reg_ready),
      .i_reg_write    (bus.reg_write),
      .i_reg_addr     (bus.reg_addr),
      .i_reg_wdata    (bus.reg_wdata),
      .o_reg_rvalid   (bus.reg_rvalid),
      .o_reg_rdata    (bus.reg_rdata),
      .o_mem_req_valid(bus.mem_req_valid),
      .i_mem_req_ready(bus.mem_req_ready),
      .o_mem_req      (bus.mem_req),
      .i_mem_rsp_valid(bus.mem_rsp_valid),
      .i_mem_rsp      (bus.mem_rsp),
      .i_mem_idle     (bus.mem_idle)
  );

  mxu_att_tb_env env;
  mxu_att_tb_test test;
  string test_name;
  int seed;
  int watchdog;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "one_block";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

    env = new(bus);
    env.trace = $test$plusargs("TRACE");
    test = make_test(env, test_name);
    if (test == null) begin
      $display("RESULT: FAIL %s unknown test", test_name);
      $fatal(1, "unknown test");
    end
    watchdog = test.watchdog;
    if ($value$plusargs("WATCHDOG=%d", watchdog)) test.watchdog = watchdog;
    $display("test %s seed %0d watchdog %0d cycles", test_name, seed, test.watchdog);

    fork
      env.run();
    join_none
    fork
      test.run();
      begin
        while (env.cycle < test.watchdog) @(env.tick);
        env.error($sformatf("watchdog: test not finished after %0d cycles, %s", test.watchdog,
                            env.sb.pending_summary()));
      end
      begin
        while (env.sb.errors < 20) @(env.tick);
      end
    join_any

    env.report();
    if (bus.assert_failures != 0) begin
      env.error($sformatf("%0d interface assertion failures", bus.assert_failures));
    end
    if (env.sb.errors == 0) begin
      $display("RESULT: PASS %s", test_name);
      $finish;
    end else begin
      $display("RESULT: FAIL %s %s", test_name, env.sb.first_error);
      $fatal(1, "test failed");
    end
  end

endmodule
