// Formal clock source, one edge per solver step.
module mxu_fv_clock (
    output reg o_clk
);

  initial o_clk = 1'b0;

  always @($global_clock) o_clk <= !o_clk;

endmodule
