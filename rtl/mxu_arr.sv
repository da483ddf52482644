// Output-stationary array of dot-product cells.
module mxu_arr
  import mxu_pkg::*;
  import mxu_dp_pkg::*;
// The size parameters take their defaults from package constants of the same name.
/* verilator lint_off VARHIDDEN */
#(
    parameter int ROWS  = mxu_pkg::ROWS,
    parameter int COLS  = mxu_pkg::COLS,
    parameter int LANES = mxu_pkg::LANES
) (
    /* verilator lint_on VARHIDDEN */
    input logic i_clk,
    input logic i_rst_n,
    input logic i_gate_en,

    // Only the assertions read the op fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input arr_ctl_t            i_arr_ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    input pe_ctl_t  [ROWS-1:0] i_pe_ctl,
    input a_opnd_t  [ROWS-1:0] i_a_opnd,
    input b_opnd_t  [COLS-1:0] i_b_opnd,

    output pe_out_t [ROWS-1:0][COLS-1:0] o_pe
);

  // CELLS
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar col = 0; col < COLS; col++) begin : g_col
      mxu_pe #(
          .LANES(LANES)
      ) u_pe (
          .i_clk    (i_clk),
          .i_rst_n  (i_rst_n),
          .i_gate_en(i_gate_en),
          .i_valid  (i_pe_ctl[row].valid),
          .i_load   (i_pe_ctl[row].load),
          .i_fp     (i_pe_ctl[row].fp),
          .i_a      (i_a_opnd[row]),
          .i_b      (i_b_opnd[col]),
          .o_pe     (o_pe[row][col])
      );
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_row_ctl_equal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pe_ctl == {ROWS{i_pe_ctl[0]}});

  a_row_ctl_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pe_ctl[0].valid == i_arr_ctl.valid
      && i_pe_ctl[0].load == (i_arr_ctl.valid && i_arr_ctl.chain_start && i_arr_ctl.step == '0)
      && i_pe_ctl[0].fp == (i_arr_ctl.valid && i_arr_ctl.fmt inside {FMT_E4M3, FMT_E5M2}));

  a_steps_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_arr_ctl.valid && i_arr_ctl.step != step_t'(STEPS - 1) |=>
      i_arr_ctl.valid && i_arr_ctl.step == $past(
      i_arr_ctl.step
  ) + step_t'(1));

  a_op_fields_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_arr_ctl.valid && i_arr_ctl.step != '0 |->
      $past(
      i_arr_ctl.valid
  ) && i_arr_ctl.fmt == $past(
      i_arr_ctl.fmt
  ) && i_arr_ctl.chain_start == $past(
      i_arr_ctl.chain_start
  ));

  // A chain continues only straight behind an INT op of the same format.
  a_chain_back_to_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_arr_ctl.valid && i_arr_ctl.step == '0 && !i_arr_ctl.chain_start |->
      $past(
      i_arr_ctl.valid
  ) && $past(
      i_arr_ctl.step
  ) == step_t'(STEPS - 1) && $past(
      i_arr_ctl.fmt
  ) == i_arr_ctl.fmt && i_arr_ctl.fmt inside {FMT_INT8, FMT_INT4});
`endif

endmodule
