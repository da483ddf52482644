// Pin-level connection between the testbench models and the matrix unit.
interface mxu_tb_if (
    input logic clk
);
  import mxu_pkg::*;

  logic      rst_n;
  logic      scan_en = 1'b0;  // low in functional operation

  // CORE PORT
  logic      uop_valid;
  logic      uop_ready;
  uop_t      uop;
  logic      flush;
  logic      issued_valid;
  id_t       issued_id;
  logic      done_valid;
  mem_done_t done;
  logic      trap_valid;
  id_t       trap_id;
  logic      result_valid;
  result_t   result;
  logic      idle;

  // LSU PORT
  logic      mem_req_valid;
  logic      mem_req_ready;
  mem_req_t  mem_req;
  logic      mem_rsp_valid;
  mem_rsp_t  mem_rsp;
  logic      mem_idle;

  // Inputs are sampled just before the edge and outputs change one time unit
  // after it, so the models see the values of the cycle that just ended.
  clocking cb @(posedge clk);
    default input #1step output #1;
    output rst_n;
    output scan_en;
    output uop_valid;
    output uop;
    output flush;
    output mem_req_ready;
    output mem_rsp_valid;
    output mem_rsp;
    output mem_idle;
    input uop_ready;
    input issued_valid;
    input issued_id;
    input done_valid;
    input done;
    input trap_valid;
    input trap_id;
    input result_valid;
    input result;
    input idle;
    input mem_req_valid;
    input mem_req;
  endclocking

  // LSU CONTRACT
  int unsigned assert_failures = 0;

`ifndef SYNTHESIS
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_req_valid && !mem_req_ready |=> mem_req_valid && $stable(
      mem_req
  ))
  else begin
    assert_failures++;
    $display("ERROR %t: LSU request withdrawn or changed before it was taken", $time);
  end

  a_no_req_in_reset :
  assert property (@(posedge clk) !rst_n |-> !mem_req_valid && !uop_ready)
  else begin
    assert_failures++;
    $display("ERROR %t: request or ready during reset", $time);
  end

  // COVER POINTS
  c_flush_with_offer :
  cover property (@(posedge clk) disable iff (!rst_n) flush && uop_valid);

  c_flush_with_fault :
  cover property (@(posedge clk) disable iff (!rst_n) flush && mem_rsp_valid && mem_rsp.fault);

  c_flush_with_issue :
  cover property (@(posedge clk) disable iff (!rst_n) flush && issued_valid);

  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) uop_valid && !uop_ready);

  c_req_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) mem_req_valid && !mem_req_ready);

  c_req_with_rsp :
  cover property (@(posedge clk) disable iff (!rst_n) mem_req_valid && mem_req_ready && mem_rsp_valid);

  c_trap :
  cover property (@(posedge clk) disable iff (!rst_n) trap_valid);

  c_done_fault :
  cover property (@(posedge clk) disable iff (!rst_n) done_valid && done.fault);

  c_done_with_issue :
  cover property (@(posedge clk) disable iff (!rst_n) done_valid && issued_valid);

  c_req_while_lsu_busy_after_reset :
  cover property (@(posedge clk) $rose(rst_n) && !mem_idle);
`endif

endinterface
