// Row pairs of one accumulator tile in flops with zero, load-row and drain write ports.
module mxu_res_ctile
  import mxu_pkg::*;
#(
    // The sizes shadow the package defaults so that reduced arrays can be built
    /* verilator lint_off VARHIDDEN */
    parameter  int COLS      = mxu_pkg::COLS,
    /* verilator lint_on VARHIDDEN */
    parameter  int PAIRS     = mxu_pkg::ROWS / 2,
    localparam int HELD_ROWS = 2 * PAIRS
) (
    input logic i_clk,
    input logic i_rst_n,

    // WHOLE-TILE CLEAR
    input logic i_zero,

    // LOAD ROW WRITE
    // The row counts from the first row held here.
    input logic                            i_row_wr,
    input row_idx_t                        i_row_wr_row,
    input logic     [COLS-1:0][WORD_W-1:0] i_row_wr_data,

    // DRAIN WRITE, THE EVEN OR THE ODD ROW OF EVERY PAIR
    input logic                                   i_beat_wr,
    input logic                                   i_beat_wr_odd,
    input logic [PAIRS-1:0][COLS-1:0][WORD_W-1:0] i_beat_wr_data,

    output logic [HELD_ROWS-1:0][COLS-1:0][WORD_W-1:0] o_words
);

  logic [HELD_ROWS-1:0][COLS-1:0][WORD_W-1:0] words_r;

  // Tile data has no reset, its contents are undefined after reset
  always_ff @(posedge i_clk) begin
    for (int r = 0; r < HELD_ROWS; r++) begin
      if (i_zero) begin
        words_r[r] <= '0;
      end else if (i_beat_wr && i_beat_wr_odd == r[0]) begin
        words_r[r] <= i_beat_wr_data[r/2];
      end else if (i_row_wr && i_row_wr_row == ROW_IDX_W'(r)) begin
        words_r[r] <= i_row_wr_data;
      end
    end
  end

  assign o_words = words_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({i_zero, i_beat_wr, i_row_wr}));

  a_row_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_row_wr |-> 32'(i_row_wr_row) < HELD_ROWS);
`endif

endmodule
