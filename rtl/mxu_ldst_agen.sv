// Start address of a memory op, base plus start row times stride, over two cycles.
module mxu_ldst_agen
  import mxu_pkg::*;
#(
    parameter int CTX_W = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // COMMAND
    input logic                 i_valid,
    input logic     [CTX_W-1:0] i_ctx,
    input addr_t                i_base,
    input addr_t                i_stride,
    input row_idx_t             i_start_row,

    // START ADDRESS
    output logic              o_valid,
    output logic  [CTX_W-1:0] o_ctx,
    output addr_t             o_addr
);

  localparam int HALF_W = ROW_IDX_W / 2;

  logic              valid_r;
  logic  [CTX_W-1:0] ctx_r;
  addr_t             base_r;
  addr_t             low_sum_r;
  addr_t             high_sum_r;
  addr_t             low_sum_nxt;
  addr_t             high_sum_nxt;

  // SHIFTED STRIDES
  // The product is split into two partial sums so that no 64-bit multiply or
  // five-operand add falls in one cycle.
  always_comb begin
    low_sum_nxt  = '0;
    high_sum_nxt = '0;
    for (int b = 0; b < HALF_W; b++) begin
      if (i_start_row[b]) begin
        low_sum_nxt = low_sum_nxt + (i_stride << b);
      end
    end
    for (int b = HALF_W; b < ROW_IDX_W; b++) begin
      if (i_start_row[b]) begin
        high_sum_nxt = high_sum_nxt + (i_stride << b);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      ctx_r      <= i_ctx;
      base_r     <= i_base;
      low_sum_r  <= low_sum_nxt;
      high_sum_r <= high_sum_nxt;
    end
  end

  // FINAL SUM
  assign o_valid = valid_r;
  assign o_ctx   = ctx_r;
  assign o_addr  = base_r + low_sum_r + high_sum_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_command_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(
      {i_ctx, i_start_row}
  ));
`endif

endmodule
