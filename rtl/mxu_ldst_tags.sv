// Tag pool of the LSU port with the context and row that own each tag.
module mxu_ldst_tags
  import mxu_pkg::*;
#(
    parameter int CTX_W = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // ALLOCATION
    output logic                 o_avail,
    output tag_t                 o_alloc_tag,
    input  logic                 i_alloc,
    input  logic     [CTX_W-1:0] i_alloc_ctx,
    input  row_idx_t             i_alloc_row,

    // RELEASE
    input  logic                 i_release,
    input  tag_t                 i_release_tag,
    output logic                 o_owner_busy,
    output logic     [CTX_W-1:0] o_owner_ctx,
    output row_idx_t             o_owner_row
);

  logic     [N_TAGS-1:0] free_r;
  logic     [N_TAGS-1:0] free_nxt;
  logic     [ CTX_W-1:0] owner_ctx_r[N_TAGS];
  row_idx_t              owner_row_r[N_TAGS];

  // LOWEST FREE TAG
  always_comb begin
    o_alloc_tag = '0;
    for (int t = N_TAGS - 1; t >= 0; t--) begin
      if (free_r[t]) begin
        o_alloc_tag = tag_t'(t);
      end
    end
  end

  assign o_avail = |free_r;

  // FREE MAP
  always_comb begin
    free_nxt = free_r;
    if (i_release) begin
      free_nxt[i_release_tag] = 1'b1;
    end
    if (i_alloc) begin
      free_nxt[o_alloc_tag] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= '1;
    end else begin
      free_r <= free_nxt;
    end
  end

  // OWNER TABLE
  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      owner_ctx_r[o_alloc_tag] <= i_alloc_ctx;
      owner_row_r[o_alloc_tag] <= i_alloc_row;
    end
  end

  assign o_owner_busy = !free_r[i_release_tag];
  assign o_owner_ctx  = owner_ctx_r[i_release_tag];
  assign o_owner_row  = owner_row_r[i_release_tag];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_alloc_has_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_avail);

  a_release_busy_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> o_owner_busy);

  a_alloc_not_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc && i_release |-> o_alloc_tag != i_release_tag);
`endif

endmodule
