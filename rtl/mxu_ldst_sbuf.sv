// Store buffer of one tile, filled by column or by row and drained by row.
module mxu_ldst_sbuf
  import mxu_pkg::*;
// The size parameters shadow the package defaults on purpose, so that reduced
// builds can override them.
/* verilator lint_off VARHIDDEN */
#(
    parameter  int ROWS       = mxu_pkg::ROWS,
    parameter  int LANES      = mxu_pkg::LANES,
    localparam int SLICE_BITS = LANES * 8
) (
    /* verilator lint_on VARHIDDEN */
    input logic i_clk,
    input logic i_rst_n,

    // FILL
    input logic                                 i_clear,
    input logic                                 i_col_valid,
    input step_t                                i_col_step,
    input logic      [ROWS-1:0][SLICE_BITS-1:0] i_col,
    input logic                                 i_row_valid,
    input row_idx_t                             i_row,
    input row_data_t                            i_row_data,

    // DRAIN
    input  logic      i_rd_en,
    input  row_idx_t  i_rd_row,
    output logic      o_rd_ready,
    output row_data_t o_rd_data
);

  localparam int ROW_SEL_W = $clog2(ROWS);

  logic [ROWS-1:0][STEPS-1:0][SLICE_BITS-1:0] data_r;
  logic [STEPS-1:0] col_done_r;
  logic [ROWS-1:0] row_done_r;
  logic [STEPS-1:0] col_we;
  logic [ROWS-1:0] row_we;
  logic [ROW_SEL_W-1:0] rd_sel;

  // WRITE ENABLES
  always_comb begin
    col_we = '0;
    row_we = '0;
    if (i_col_valid) begin
      col_we[i_col_step] = 1'b1;
    end
    if (i_row_valid) begin
      row_we[i_row[ROW_SEL_W-1:0]] = 1'b1;
    end
  end

  // DATA
  always_ff @(posedge i_clk) begin
    for (int r = 0; r < ROWS; r++) begin
      for (int c = 0; c < STEPS; c++) begin
        if (col_we[c]) begin
          data_r[r][c] <= i_col[r];
        end else if (row_we[r]) begin
          data_r[r][c] <= i_row_data[c*SLICE_BITS+:SLICE_BITS];
        end
      end
    end
  end

  // FILL TRACKING
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      col_done_r <= '0;
      row_done_r <= '0;
    end else begin
      col_done_r <= col_done_r | col_we;
      row_done_r <= row_done_r | row_we;
    end
  end

  // ROW READ
  // A column-filled row is complete only once every column has landed.
  assign rd_sel     = i_rd_row[ROW_SEL_W-1:0];
  assign o_rd_ready = row_done_r[rd_sel] || &col_done_r;
  assign o_rd_data  = row_data_t'(data_r[rd_sel]);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_fill_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_col_valid && i_row_valid));

  a_no_fill_at_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear |-> !i_col_valid && !i_row_valid);

  a_row_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_valid |-> int'(i_row) < ROWS);

  // The head row of a LOAD context steps past the last row of a reduced build, so the
  // range holds only while a STORE is at the head.
  a_read_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> int'(i_rd_row) < ROWS);
`endif

endmodule
