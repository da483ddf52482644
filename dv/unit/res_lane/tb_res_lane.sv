// Result lane testbench against the generated FP8 and INT vectors.
module tb_res_lane;
  import mxu_pkg::*;
  import mxu_res_vectors_pkg::*;

  localparam int TIMEOUT = 100_000;
  localparam int MAX_REPORTS = 10;

  logic                 clk;
  logic                 rst_n;
  logic                 valid;
  fmt_e                 fmt;
  pe_out_t              pe;
  logic    [WORD_W-1:0] c;
  logic                 out_valid;
  logic    [WORD_W-1:0] result;
  fflags_t              fflags;

  lane_vector_t         vectors   [$];
  lane_vector_t         pending   [$];
  int                   errors;
  int                   checked;
  int                   cycle;

  mxu_res_lane u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_valid (valid),
      .i_fmt   (fmt),
      .i_pe    (pe),
      .i_c     (c),
      .o_valid (out_valid),
      .o_result(result),
      .o_fflags(fflags)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // CHECKER
  task automatic check_output();
    lane_vector_t v;
    if (!out_valid) return;
    if (pending.size() == 0) begin
      errors++;
      $display("ERROR cycle %0d: output with no vector in flight", cycle);
      return;
    end
    v = pending.pop_front();
    checked++;
    if (result !== v.result || fflags !== v.fflags) begin
      errors++;
      if (errors <= MAX_REPORTS) begin
        $display("ERROR line %0d fmt %s c %h: got %h flags %b, expected %h flags %b", v.line,
                 v.fmt.name(), v.c, result, fflags, v.result, v.fflags);
      end
    end
  endtask

  task automatic drive_idle();
    valid = 1'b0;
    fmt = fmt_e'($urandom_range(0, 3));
    pe = pe_out_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    c = $urandom;
  endtask

  // STIMULUS
  initial begin
    string dir;
    int index;
    if (!$value$plusargs("cases=%s", dir)) dir = "dv/tests/cases";
    read_lane_vectors("tb_res_lane", {dir, "/res_lane_directed.txt"}, vectors);
    read_lane_vectors("tb_res_lane", {dir, "/res_lane_random.txt"}, vectors);
    errors  = 0;
    checked = 0;
    cycle   = 0;
    rst_n   = 1'b0;
    drive_idle();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    index = 0;
    while (index < vectors.size()) begin
      @(negedge clk);
      cycle++;
      check_output();

      // Reset once in mid-stream, with vectors in flight
      if (index == vectors.size() / 2 && rst_n) begin
        rst_n = 1'b0;
        drive_idle();
        @(negedge clk);
        cycle++;
        if (out_valid) begin
          errors++;
          $display("ERROR cycle %0d: output valid in reset", cycle);
        end
        pending.delete();
        rst_n = 1'b1;
        // first cycle after reset takes a vector
      end

      if ($urandom_range(0, 9) < 8) begin
        valid = 1'b1;
        fmt = vectors[index].fmt;
        pe = vectors[index].pe;
        c = vectors[index].c;
        pending.push_back(vectors[index]);
        index++;
      end else begin
        drive_idle();
      end
    end
    repeat (4) begin
      @(negedge clk);
      cycle++;
      check_output();
      drive_idle();
    end

    if (pending.size() != 0) begin
      $display("RESULT: FAIL tb_res_lane %0d vectors never came out", pending.size());
      $fatal(1);
    end
    if (errors != 0) begin
      $display("RESULT: FAIL tb_res_lane %0d mismatches in %0d vectors", errors, checked);
      $fatal(1);
    end
    $display("checked %0d vectors", checked);
    $display("RESULT: PASS tb_res_lane");
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (TIMEOUT) @(posedge clk);
    $display("RESULT: FAIL tb_res_lane watchdog after %0d cycles", TIMEOUT);
    $fatal(1);
  end

endmodule
