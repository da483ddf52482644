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

    // Only valid is read, the drain slot t+18.
    /* verilator lint_off UNUSEDSIGNAL */
    input drain_t i_drain,
    /* verilator lint_on UNUSEDSIGNAL */

    // Only the assertions read the op fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input arr_ctl_t            i_arr_ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    input pe_ctl_t  [ROWS-1:0] i_pe_ctl,
    input a_opnd_t  [ROWS-1:0] i_a_opnd,
    input b_opnd_t  [COLS-1:0] i_b_opnd,

    output pe_out_t [ROWS/2-1:0][COLS-1:0] o_drain_bus
);

  localparam int PAIRS = ROWS / 2;

  pe_out_t [ROWS-1:0][COLS-1:0] pe_out;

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
          .o_pe     (pe_out[row][col])
      );
    end
  end

  // DRAIN BUSES
  // The two rows of a pair share one bus per column. In the drain cycle the bus carries
  // the even row straight from its accumulator while the odd row is copied into a register
  // beside the pair, and the next cycle the bus carries that copy. The register sits here
  // rather than in the cell, so the cell stays one macro for every place and an even-row
  // cell carries no unused register.
  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair
    logic beat1_r;  // odd row on the bus

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        beat1_r <= 1'b0;
      end else begin
        beat1_r <= i_drain.valid;
      end
    end

    for (genvar col = 0; col < COLS; col++) begin : g_col
      logic    drain_clk;
      pe_out_t odd_r;

      // The copy loads only on a drain.
      mxu_clkgate u_drain_gate (
          .i_clk    (i_clk),
          .i_en     (i_drain.valid),
          .i_test_en(1'b0),
          .o_gclk   (drain_clk)
      );

      always_ff @(posedge drain_clk) begin
        odd_r <= pe_out[2*pair+1][col];
      end

      assign o_drain_bus[pair][col] = beat1_r ? odd_r : pe_out[2*pair][col];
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

  // Drain beats of every pair and column
  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair_check
    // Drains are at least one op apart, so the two beats never overlap the next drain.
    a_drain_spacing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_drain.valid |-> !g_pair[pair].beat1_r);

    a_beat1_after_drain :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) g_pair[pair].beat1_r == ($past(
        i_drain.valid
    ) && $past(
        i_rst_n
    )));

    for (genvar col = 0; col < COLS; col++) begin : g_col_check
      a_bus_even_row :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !g_pair[pair].beat1_r |-> o_drain_bus[pair][col] == pe_out[2*pair][col]);

      // Step 0 of the next op can change the odd row at the end of the drain cycle, and
      // the copy must still carry the row as it was drained.
      a_bus_odd_row :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          g_pair[pair].beat1_r |-> o_drain_bus[pair][col] == $past(
          pe_out[2*pair+1][col]
      ));
    end
  end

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
