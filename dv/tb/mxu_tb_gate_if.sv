// Probe of the clock gates and registers of the array, sampled like the ports.
interface mxu_tb_gate_if
  import mxu_pkg::*;
(
    input logic clk,
    input logic [ROWS-1:0][COLS-1:0] acc_gate_open,  // enable at each gate

    // SCAN PROBE
    // Flags and gated clock edges of every register, from mxu_tb_reg_probe
    input logic scan_en,
    input logic widths_match,  // every probe as wide as its register
    input logic [ROWS-1:0] a_loaded,
    input logic [ROWS-1:0] a_changed,
    input logic [ROWS-1:0][7:0] a_edges,
    input logic [COLS-1:0] b_loaded,
    input logic [COLS-1:0] b_changed,
    input logic [COLS-1:0][7:0] b_edges,
    input logic [ROWS/2-1:0][COLS-1:0] odd_loaded,  // odd-row drain copy of each row pair
    input logic [ROWS/2-1:0][COLS-1:0] odd_changed,
    input logic [ROWS/2-1:0][COLS-1:0][7:0] odd_edges,
    input logic [ROWS-1:0][COLS-1:0] sum_loaded,
    input logic [ROWS-1:0][COLS-1:0] sum_changed,
    input logic [ROWS-1:0][COLS-1:0][7:0] sum_edges,
    input logic [ROWS-1:0][COLS-1:0] carry_loaded,
    input logic [ROWS-1:0][COLS-1:0] carry_changed,
    input logic [ROWS-1:0][COLS-1:0][7:0] carry_edges
);

  clocking cb @(posedge clk);
    default input #1step;
    input acc_gate_open;
    input scan_en;
    input a_loaded;
    input a_changed;
    input a_edges;
    input b_loaded;
    input b_changed;
    input b_edges;
    input odd_loaded;
    input odd_changed;
    input odd_edges;
    input sum_loaded;
    input sum_changed;
    input sum_edges;
    input carry_loaded;
    input carry_changed;
    input carry_edges;
  endclocking

endinterface
