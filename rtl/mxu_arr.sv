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
    input logic i_scan_en,  // every gated clock runs

    // Only valid is read, the drain slot t+18.
    /* verilator lint_off UNUSEDSIGNAL */
    input drain_t i_drain,
    /* verilator lint_on UNUSEDSIGNAL */

    // The op of the next array step from mxu_trf, and its step controls and decoded
    // operands from mxu_unpk
    input arr_ctl_t            i_arr_ctl,
    input pe_ctl_t             i_pe_ctl,
    input a_opnd_t  [ROWS-1:0] i_a_opnd,
    input b_opnd_t  [COLS-1:0] i_b_opnd,

    output arr_ctl_t                        o_arr_ctl,   // op of the array step, to mxu_res
    output pe_out_t  [ROWS/2-1:0][COLS-1:0] o_drain_bus
);

  localparam int PAIRS = ROWS / 2;

  pe_out_t [ROWS-1:0][COLS-1:0] pe_out;
  pe_ctl_t [ROWS-1:0] pe_ctl;
  logic [ROWS-1:0] gate_en;  // CFG gating enable, one copy per row
  a_opnd_t [ROWS-1:0] a_opnd;
  b_opnd_t [COLS-1:0] b_opnd;
  arr_ctl_t arr_ctl_r;

  // STEP CONTROL
  // Every row of cells takes its controls from a flop of its own, because one flop into all
  // of them misses the cycle. The copies are equal, so each is marked keep to stop synthesis
  // from merging them. They run on the free clock and load every cycle, so an idle array
  // holds valid low and every copy leaves reset known.
  // The gating enable is copied per row in the same way, so it reaches the cells a cycle after
  // the CFG register. The delay is harmless, because gating never changes a result and a CSR
  // write issues only once the array is empty.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arr_ctl_r <= '0;
    end else begin
      arr_ctl_r <= i_pe_ctl.valid ? i_arr_ctl : '0;
    end
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_row_ctl
    pe_ctl_t pe_ctl_r;
    logic    gate_en_r;

    (* keep *)
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pe_ctl_r  <= '0;
        gate_en_r <= 1'b0;
      end else begin
        pe_ctl_r  <= i_pe_ctl;
        gate_en_r <= i_gate_en;
      end
    end

    assign pe_ctl[row]  = pe_ctl_r;
    assign gate_en[row] = gate_en_r;
  end

  // OPERAND REGISTERS
  // One register per row (A) and per column (B), placed at the middle of its line, so the
  // wire from mxu_unpk and the wire to the farthest cell split the distance between the
  // decode cycle and the step. The clock runs in array steps only.
  for (genvar row = 0; row < ROWS; row++) begin : g_a_reg
    logic    opnd_clk;
    a_opnd_t opnd_r;

    mxu_clkgate u_gate (
        .i_clk    (i_clk),
        .i_en     (i_pe_ctl.valid),
        .i_test_en(i_scan_en),
        .o_gclk   (opnd_clk)
    );

    always_ff @(posedge opnd_clk) begin
      opnd_r <= i_a_opnd[row];
    end

    assign a_opnd[row] = opnd_r;
  end

  for (genvar col = 0; col < COLS; col++) begin : g_b_reg
    logic    opnd_clk;
    b_opnd_t opnd_r;

    mxu_clkgate u_gate (
        .i_clk    (i_clk),
        .i_en     (i_pe_ctl.valid),
        .i_test_en(i_scan_en),
        .o_gclk   (opnd_clk)
    );

    always_ff @(posedge opnd_clk) begin
      opnd_r <= i_b_opnd[col];
    end

    assign b_opnd[col] = opnd_r;
  end

  assign o_arr_ctl = arr_ctl_r;

  // CELLS
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar col = 0; col < COLS; col++) begin : g_col
      mxu_pe #(
          .LANES(LANES)
      ) u_pe (
          .i_clk    (i_clk),
          .i_rst_n  (i_rst_n),
          .i_gate_en(gate_en[row]),
          .i_scan_en(i_scan_en),
          .i_valid  (pe_ctl[row].valid),
          .i_load   (pe_ctl[row].load),
          .i_fp     (pe_ctl[row].fp),
          .i_a      (a_opnd[row]),
          .i_b      (b_opnd[col]),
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

    // The flags of all pairs are equal, and keep stops synthesis from merging them into one
    // flop that would drive every bus multiplexer of the array.
    (* keep *)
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
          .i_test_en(i_scan_en),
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pe_ctl == {ROWS{pe_ctl[0]}});

  // A reset cycle clears the copies whatever CFG holds.
  for (genvar row = 0; row < ROWS; row++) begin : g_gate_check
    a_row_gate_en :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) gate_en[row] == ($past(
        i_gate_en
    ) && $past(
        i_rst_n
    )));
  end

  a_row_ctl_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pe_ctl[0].valid == arr_ctl_r.valid
      && pe_ctl[0].load == (arr_ctl_r.valid && arr_ctl_r.chain_start && arr_ctl_r.step == '0)
      && pe_ctl[0].fp == (arr_ctl_r.valid && arr_ctl_r.fmt inside {FMT_E4M3, FMT_E5M2}));

  a_idle_valid_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_pe_ctl.valid |=> pe_ctl == '0 && arr_ctl_r == '0);

  a_no_store_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arr_ctl_r.valid |-> !arr_ctl_r.store);

  a_ctl_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !arr_ctl_r.valid |-> arr_ctl_r == '0);

  // The operand registers hold the last step's operands until the next step loads them.
  for (genvar row = 0; row < ROWS; row++) begin : g_a_check
    a_a_opnd_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pe_ctl[row].valid |-> a_opnd[row] == $past(
        i_a_opnd[row]
    ));
  end

  for (genvar col = 0; col < COLS; col++) begin : g_b_check
    a_b_opnd_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pe_ctl[0].valid |-> b_opnd[col] == $past(
        i_b_opnd[col]
    ));
  end

  // Scan shift loads every operand register and drain copy every cycle.
  for (genvar row = 0; row < ROWS; row++) begin : g_a_scan
    a_a_opnd_scan :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_scan_en |=> a_opnd[row] == $past(
        i_a_opnd[row]
    ));
  end

  for (genvar col = 0; col < COLS; col++) begin : g_b_scan
    a_b_opnd_scan :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_scan_en |=> b_opnd[col] == $past(
        i_b_opnd[col]
    ));
  end

  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_odd_scan
    for (genvar col = 0; col < COLS; col++) begin : g_col
      a_odd_scan :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_scan_en |=> g_pair[pair].g_col[col].odd_r == $past(
          pe_out[2*pair+1][col]
      ));
    end
  end

  a_steps_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arr_ctl_r.valid && arr_ctl_r.step != step_t'(STEPS - 1) |=>
      arr_ctl_r.valid && arr_ctl_r.step == $past(
      arr_ctl_r.step
  ) + step_t'(1));

  a_op_fields_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arr_ctl_r.valid && arr_ctl_r.step != '0 |->
      $past(
      arr_ctl_r.valid
  ) && arr_ctl_r.fmt == $past(
      arr_ctl_r.fmt
  ) && arr_ctl_r.chain_start == $past(
      arr_ctl_r.chain_start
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
      arr_ctl_r.valid && arr_ctl_r.step == '0 && !arr_ctl_r.chain_start |->
      $past(
      arr_ctl_r.valid
  ) && $past(
      arr_ctl_r.step
  ) == step_t'(STEPS - 1) && $past(
      arr_ctl_r.fmt
  ) == arr_ctl_r.fmt && arr_ctl_r.fmt inside {FMT_INT8, FMT_INT4});
`endif

endmodule
