// One-read one-write RAM wrapper with a registered read address.
module mxu_ram_1r1w #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 32,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data
);

  // BEHAVIOURAL MODEL
  // The flow swaps this body for a fakeregfile macro. Read during a write of the
  // same address returns the old word, which no caller relies on.
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rd_data_r;

  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      mem_r[i_wr_addr] <= i_wr_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      rd_data_r <= mem_r[i_rd_addr];
    end
  end

  assign o_rd_data = rd_data_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rd_addr_known :
  assert property (@(posedge i_clk) i_rd_en |-> !$isunknown(i_rd_addr));

  a_wr_addr_known :
  assert property (@(posedge i_clk) i_wr_en |-> !$isunknown(i_wr_addr));
`endif

endmodule
