// Input tile file in skewed banks, with one row write and two K-slice reads a cycle.
module mxu_trf
  import mxu_pkg::*;
#(
    // The sizes default to the package constants they shadow.
    /* verilator lint_off VARHIDDEN */
    parameter int ROWS = mxu_pkg::ROWS,
    parameter int LANES = mxu_pkg::LANES,
    /* verilator lint_on VARHIDDEN */
    localparam int SLICE_BITS = LANES * 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input arr_ctl_t i_arr_ctl,
    input trf_wr_t  i_wr,

    output arr_ctl_t                            o_arr_ctl,
    output logic     [ROWS-1:0][SLICE_BITS-1:0] o_a_slice,
    output logic     [ROWS-1:0][SLICE_BITS-1:0] o_b_slice
);

  localparam int BANKS = STEPS;  // one bank per K-slice of a row
  localparam int BANK_SEL_W = $clog2(BANKS);
  localparam int ROW_SEL_W = $clog2(ROWS);
  localparam int DEPTH = N_IN_TILES * ROWS;
  localparam int BANK_ADDR_W = $clog2(DEPTH);

  typedef logic [BANK_SEL_W-1:0] bank_sel_t;
  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;
  typedef logic [BANKS-1:0][SLICE_BITS-1:0] bank_row_t;

  // PARAMETER CHECK
  if (ROWS < 2 || ROWS > BANKS || ROWS != (1 << ROW_SEL_W)) begin : g_bad_rows
    $error("ROWS must be a power of two from 2 to the number of banks");
  end
  if (BANKS * SLICE_BITS > ROW_W) begin : g_bad_lanes
    $error("a row of BANKS slices must fit the memory row");
  end

  // WRITE PATH
  // Row r is rotated up by r chunks, so bank b takes chunk (b - r) mod BANKS.
  bank_row_t  wr_row;
  bank_row_t  wr_rotated;
  bank_addr_t wr_addr;

  assign wr_row  = i_wr.data[BANKS*SLICE_BITS-1:0];
  assign wr_addr = {i_wr.tile, i_wr.row[ROW_SEL_W-1:0]};

  mxu_trf_rot #(
      .CHUNKS     (BANKS),
      .WIDTH      (SLICE_BITS),
      .TOWARD_HIGH(1'b1)
  ) u_wr_rot (
      .i_data  (wr_row),
      .i_amount(bank_sel_t'(i_wr.row)),
      .o_data  (wr_rotated)
  );

  // READ ADDRESSES
  // In step s, bank b serves row (b - s) mod BANKS, and stays idle when that row does not exist.
  bank_sel_t  [BANKS-1:0] rd_row;
  logic       [BANKS-1:0] rd_live;
  logic       [BANKS-1:0] rd_a_en;
  logic       [BANKS-1:0] rd_b_en;
  bank_addr_t [BANKS-1:0] rd_a_addr;
  bank_addr_t [BANKS-1:0] rd_b_addr;

  for (genvar b = 0; b < BANKS; b++) begin : g_rd_addr
    assign rd_row[b] = bank_sel_t'(b) - i_arr_ctl.step;

    if (ROWS == BANKS) begin : g_all_rows
      assign rd_live[b] = 1'b1;
    end else begin : g_some_rows
      assign rd_live[b] = (rd_row[b] >> ROW_SEL_W) == '0;
    end

    assign rd_a_en[b]   = i_arr_ctl.valid && rd_live[b];
    assign rd_b_en[b]   = i_arr_ctl.valid && rd_live[b] && !i_arr_ctl.store;
    assign rd_a_addr[b] = {i_arr_ctl.a_tile, rd_row[b][ROW_SEL_W-1:0]};
    assign rd_b_addr[b] = {i_arr_ctl.b_tile, rd_row[b][ROW_SEL_W-1:0]};
  end

  // BANKS
  // Each port has its own copy of every bank, and a row write goes to both copies.
  bank_row_t a_bank_data;
  bank_row_t b_bank_data;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    mxu_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(SLICE_BITS)
    ) u_bank_a (
        .i_clk    (i_clk),
        .i_rd_en  (rd_a_en[b]),
        .i_rd_addr(rd_a_addr[b]),
        .o_rd_data(a_bank_data[b]),
        .i_wr_en  (i_wr.valid),
        .i_wr_addr(wr_addr),
        .i_wr_data(wr_rotated[b])
    );

    mxu_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(SLICE_BITS)
    ) u_bank_b (
        .i_clk    (i_clk),
        .i_rd_en  (rd_b_en[b]),
        .i_rd_addr(rd_b_addr[b]),
        .o_rd_data(b_bank_data[b]),
        .i_wr_en  (i_wr.valid),
        .i_wr_addr(wr_addr),
        .i_wr_data(wr_rotated[b])
    );
  end

  // CONTROL DELAY
  arr_ctl_t arr_ctl_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arr_ctl_r <= '0;
    end else begin
      arr_ctl_r <= i_arr_ctl;
    end
  end

  assign o_arr_ctl = arr_ctl_r;

  // READ ALIGNMENT
  // Row r of the slice sits in bank (r + s) mod BANKS, so the bank outputs rotate down by s.
  // Below full size only the first ROWS chunks of each rotator are used.
  /* verilator lint_off UNUSEDSIGNAL */
  bank_row_t a_rotated;
  bank_row_t b_rotated;
  /* verilator lint_on UNUSEDSIGNAL */

  mxu_trf_rot #(
      .CHUNKS     (BANKS),
      .WIDTH      (SLICE_BITS),
      .TOWARD_HIGH(1'b0)
  ) u_a_rot (
      .i_data  (a_bank_data),
      .i_amount(bank_sel_t'(arr_ctl_r.step)),
      .o_data  (a_rotated)
  );

  mxu_trf_rot #(
      .CHUNKS     (BANKS),
      .WIDTH      (SLICE_BITS),
      .TOWARD_HIGH(1'b0)
  ) u_b_rot (
      .i_data  (b_bank_data),
      .i_amount(bank_sel_t'(arr_ctl_r.step)),
      .o_data  (b_rotated)
  );

  assign o_a_slice = a_rotated[ROWS-1:0];
  assign o_b_slice = b_rotated[ROWS-1:0];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      i_arr_ctl.valid
  ) && !$isunknown(
      i_wr.valid
  ));

  a_rd_addr_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_arr_ctl.valid |-> !$isunknown(
      {i_arr_ctl.store, i_arr_ctl.a_tile, i_arr_ctl.step}
  ) && (i_arr_ctl.store || !$isunknown(
      i_arr_ctl.b_tile
  )));

  a_wr_addr_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr.valid |-> !$isunknown(
      {i_wr.tile, i_wr.row}
  ));

  a_wr_row_exists :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr.valid |-> int'(i_wr.row) < ROWS);

  // Every step reads all rows of the tile, so a write to that tile meets a read of its row.
  a_no_rd_wr_same_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_arr_ctl.valid && i_wr.valid |-> i_wr.tile != i_arr_ctl.a_tile &&
      (i_arr_ctl.store || i_wr.tile != i_arr_ctl.b_tile));
`endif

endmodule
