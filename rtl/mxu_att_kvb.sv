// K and V block buffers in skewed 32-bit RAM banks, with half-slot bookkeeping.
module mxu_att_kvb
  import mxu_att_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // WALKER AND RESPONSES
    input  att_alloc_t                     i_alloc,
    input  att_close_t                     i_close,
    // The bank and the fault bit of a response do not change where its row goes.
    /* verilator lint_off UNUSEDSIGNAL */
    input  att_rd_rsp_t                    i_kv_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [N_HALF_SLOTS-1:0] o_k_free,
    output logic        [N_HALF_SLOTS-1:0] o_v_free,

    // CONSUMERS
    output att_head_t     o_k_head,
    input  logic          i_k_release,
    output att_head_t     o_v_head,
    input  logic          i_v_release,
    input  att_slice_rd_t i_k_rd,
    output att_slice_t    o_k_rd_data,
    input  att_slice_rd_t i_v_rd,
    output att_slice_t    o_v_rd_data
);

  // BUFFER SELECT
  // A faulted response still writes its row, so that the block's count closes.
  att_alloc_t k_alloc;
  att_alloc_t v_alloc;
  att_close_t k_close;
  att_close_t v_close;
  logic       k_wr;
  logic       v_wr;

  always_comb begin
    k_alloc       = i_alloc;
    k_alloc.valid = i_alloc.valid && !i_alloc.v;
    v_alloc       = i_alloc;
    v_alloc.valid = i_alloc.valid && i_alloc.v;
    k_close       = i_close;
    k_close.valid = i_close.valid && !i_close.v;
    v_close       = i_close;
    v_close.valid = i_close.valid && i_close.v;
  end

  assign k_wr = i_kv_rsp.valid && !i_kv_rsp.dest.v;
  assign v_wr = i_kv_rsp.valid && i_kv_rsp.dest.v;

  // K BUFFER
  mxu_att_kvb_buf u_k (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (i_flush),
      .i_alloc   (k_alloc),
      .i_close   (k_close),
      .i_wr_valid(k_wr),
      .i_wr_slot (i_kv_rsp.dest.slot),
      .i_wr_token(i_kv_rsp.dest.token),
      .i_wr_data (i_kv_rsp.data),
      .o_free    (o_k_free),
      .o_head    (o_k_head),
      .i_release (i_k_release),
      .i_rd      (i_k_rd),
      .o_rd_data (o_k_rd_data)
  );

  // V BUFFER
  mxu_att_kvb_buf u_v (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (i_flush),
      .i_alloc   (v_alloc),
      .i_close   (v_close),
      .i_wr_valid(v_wr),
      .i_wr_slot (i_kv_rsp.dest.slot),
      .i_wr_token(i_kv_rsp.dest.token),
      .i_wr_data (i_kv_rsp.data),
      .o_free    (o_v_free),
      .o_head    (o_v_head),
      .i_release (i_v_release),
      .i_rd      (i_v_rd),
      .o_rd_data (o_v_rd_data)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) !$isunknown(
      {
        i_alloc.valid,
        i_close.valid,
        i_kv_rsp.valid,
        i_k_release,
        i_v_release,
        i_k_rd.valid,
        i_v_rd.valid
      }
  ));

`endif

endmodule
