// Probe of the accumulator clock gates of the array, sampled like the ports.
interface mxu_tb_gate_if (
    input logic clk,
    input logic [mxu_pkg::ROWS-1:0][mxu_pkg::COLS-1:0] acc_gate_open  // enable at each gate
);

  clocking cb @(posedge clk);
    default input #1step;
    input acc_gate_open;
  endclocking

endinterface
