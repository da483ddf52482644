// Load check of one array register and its gated clock, read through the hierarchy.
module mxu_tb_reg_probe #(
    parameter int WIDTH = 1
) (
    input logic             i_clk,
    input logic             i_reg_clk,  // gated clock of the register
    input logic [WIDTH-1:0] i_d,
    input logic [WIDTH-1:0] i_q,

    output logic       o_loaded,   // the register holds its D input of the last clock edge
    output logic       o_changed,  // that D input differed from the register
    output logic [7:0] o_edges     // rising edges of the gated clock at that clock edge
);

  logic [WIDTH-1:0] d_r;
  logic [WIDTH-1:0] q_r;
  int               edge_count = 0;
  int               edge_count_r = 0;

  // Both count updates are nonblocking, so the copy at a clock edge takes the count from
  // before a gated edge in the same time step.
  always @(posedge i_reg_clk) edge_count <= edge_count + 1;

  always @(posedge i_clk) begin
    d_r          <= i_d;
    q_r          <= i_q;
    edge_count_r <= edge_count;
  end

  assign o_loaded  = i_q == d_r;
  assign o_changed = d_r != q_r;
  assign o_edges   = 8'(edge_count - edge_count_r);

endmodule
