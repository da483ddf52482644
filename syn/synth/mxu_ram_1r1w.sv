// One-read one-write RAM wrapper mapped to the ASAP7 register-file macros for synthesis.
module mxu_ram_1r1w #(
    parameter  int DEPTH  = 128,
    parameter  int WIDTH  = 32,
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

  // MACRO SELECTION
  // The word is padded to the macro width, and the write mask keeps the pad bits idle.
  if (DEPTH == 128 && WIDTH <= 64) begin : g_128x64
    localparam int MACRO_W = 64;

    logic [MACRO_W-1:0] rd_word;

    fakeregfile_128x64 u_macro (
        .rclk     (i_clk),
        .ren_in   (i_rd_en),
        .raddr_in (i_rd_addr),
        .rdata_out(rd_word),
        .wclk     (i_clk),
        .wen_in   (i_wr_en),
        .waddr_in (i_wr_addr),
        .wdata_in (MACRO_W'(i_wr_data)),
        .wmask_in (MACRO_W'({WIDTH{1'b1}}))
    );

    assign o_rd_data = rd_word[WIDTH-1:0];
  end else if (DEPTH == 32 && WIDTH <= 46) begin : g_32x46
    localparam int MACRO_W = 46;

    logic [MACRO_W-1:0] rd_word;

    fakeregfile_32x46 u_macro (
        .rclk     (i_clk),
        .ren_in   (i_rd_en),
        .raddr_in (i_rd_addr),
        .rdata_out(rd_word),
        .wclk     (i_clk),
        .wen_in   (i_wr_en),
        .waddr_in (i_wr_addr),
        .wdata_in (MACRO_W'(i_wr_data)),
        .wmask_in (MACRO_W'({WIDTH{1'b1}}))
    );

    assign o_rd_data = rd_word[WIDTH-1:0];
  end else begin : g_no_macro
    $error("no register-file macro matches DEPTH and WIDTH");
  end

endmodule
