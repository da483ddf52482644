// Result lanes of a range of row pairs, with the rows of the four C tiles that they write.
module mxu_res_half
  import mxu_pkg::*;
#(
    // The sizes shadow the package defaults so that reduced arrays can be built
    /* verilator lint_off VARHIDDEN */
    parameter  int COLS       = mxu_pkg::COLS,
    /* verilator lint_on VARHIDDEN */
    parameter  int FIRST_PAIR = 0,
    parameter  int PAIRS      = mxu_pkg::ROWS / 4,
    localparam int FIRST_ROW  = 2 * FIRST_PAIR,
    localparam int HELD_ROWS  = 2 * PAIRS,
    localparam int ROW_SEL_W  = $clog2(HELD_ROWS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // LANE INPUT, BEAT 0 OR BEAT 1
    input logic    [PAIRS-1:0]           i_lane_valid,
    input logic    [PAIRS-1:0]           i_lane_odd,
    input c_tile_t [PAIRS-1:0]           i_lane_c_tile,
    input fmt_e    [PAIRS-1:0]           i_lane_fmt,
    input pe_out_t [PAIRS-1:0][COLS-1:0] i_drain_bus,

    // WRITE-BACK, TWO CYCLES LATER
    input logic    i_wb_valid,
    input logic    i_wb_odd,
    input c_tile_t i_wb_c_tile,

    // TILE PORTS
    // Row numbers are those of the whole tile. Writes and reads come only for rows held here.
    input  czero_t                          i_czero,
    input  logic                            i_row_wr,
    input  c_tile_t                         i_row_wr_c_tile,
    input  row_idx_t                        i_row_wr_row,
    input  logic     [COLS-1:0][WORD_W-1:0] i_row_wr_data,
    input  logic                            i_row_rd,
    input  c_tile_t                         i_row_rd_c_tile,
    input  row_idx_t                        i_row_rd_row,
    output logic     [COLS-1:0][WORD_W-1:0] o_row_rd_data,

    output fflags_t o_fflags
);

  typedef logic [WORD_W-1:0] word_t;

  word_t    [N_C_TILES-1:0][HELD_ROWS-1:0][COLS-1:0] words;
  row_idx_t                                          wr_row;
  row_idx_t                                          rd_row;

  assign wr_row = i_row_wr_row - ROW_IDX_W'(FIRST_ROW);
  assign rd_row = i_row_rd_row - ROW_IDX_W'(FIRST_ROW);

  // LANES
  // Beat 0 adds the even row of each pair and beat 1 the odd row, both read from the tile
  // in the lane's own cycle. Every pair selects its C row with its own controls.
  logic    [PAIRS-1:0][COLS-1:0] lane_valid;
  word_t   [PAIRS-1:0][COLS-1:0] lane_result;
  fflags_t [PAIRS-1:0][COLS-1:0] lane_fflags;

  for (genvar p = 0; p < PAIRS; p++) begin : g_lane_pair
    word_t [COLS-1:0] pair_c;

    assign pair_c = i_lane_odd[p] ? words[i_lane_c_tile[p]][2*p+1] : words[i_lane_c_tile[p]][2*p];

    for (genvar c = 0; c < COLS; c++) begin : g_lane_col
      mxu_res_lane u_lane (
          .i_clk   (i_clk),
          .i_rst_n (i_rst_n),
          .i_valid (i_lane_valid[p]),
          .i_fmt   (i_lane_fmt[p]),
          .i_pe    (i_drain_bus[p][c]),
          .i_c     (pair_c[c]),
          .o_valid (lane_valid[p][c]),
          .o_result(lane_result[p][c]),
          .o_fflags(lane_fflags[p][c])
      );
    end
  end

  // FLAGS
  always_comb begin
    o_fflags = '0;
    for (int p = 0; p < PAIRS; p++) begin
      for (int c = 0; c < COLS; c++) begin
        o_fflags |= lane_fflags[p][c];
      end
    end
  end

  // ACCUMULATOR TILE ROWS
  for (genvar t = 0; t < N_C_TILES; t++) begin : g_tile
    mxu_res_ctile #(
        .COLS (COLS),
        .PAIRS(PAIRS)
    ) u_ctile (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_zero        (i_czero.valid && i_czero.c_tile == C_TILE_W'(t)),
        .i_row_wr      (i_row_wr && i_row_wr_c_tile == C_TILE_W'(t)),
        .i_row_wr_row  (wr_row),
        .i_row_wr_data (i_row_wr_data),
        .i_beat_wr     (i_wb_valid && i_wb_c_tile == C_TILE_W'(t)),
        .i_beat_wr_odd (i_wb_odd),
        .i_beat_wr_data(lane_result),
        .o_words       (words[t])
    );
  end

  // ROW READ
  assign o_row_rd_data = words[i_row_rd_c_tile][rd_row[ROW_SEL_W-1:0]];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_lane_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_valid == {(PAIRS * COLS) {i_wb_valid}});

  a_write_row_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_wr |-> 32'(wr_row) < HELD_ROWS);

  a_read_row_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_rd |-> 32'(rd_row) < HELD_ROWS);

  // A drain write-back and a load row never land on one row of a tile
  a_write_back_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wb_valid && i_row_wr && i_row_wr_c_tile == i_wb_c_tile |-> wr_row[0] != i_wb_odd);
`endif

endmodule
