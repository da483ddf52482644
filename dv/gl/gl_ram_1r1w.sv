// Behavioural RAM for the engine's gate-level run, with words that power up as random bits.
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

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rd_data_r;

  // POWER-UP STATE
  // An SRAM word holds some pattern of ones and zeros after power-up, never an unknown, so
  // every word starts random. The read register and every flop of the netlist start unknown.
  initial begin
    for (int word = 0; word < DEPTH; word++) begin
      for (int index = 0; index < WIDTH; index++) begin
        mem_r[word][index] = 1'($urandom);
      end
    end
  end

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

endmodule
