// Random simulation of the array proof harness with its concurrent properties.
module tb_fv_arr;
  import mxu_pkg::*;

  localparam int HARNESS_ROWS = 2;
  localparam int HARNESS_COLS = 2;
  localparam int HARNESS_LANES = 2;
  localparam int SLICE_BITS = HARNESS_LANES * 8;
  localparam int CYCLES = 30000;
  localparam int EVENTS = 14;
  localparam int SWEEP_MODES = 16;
  localparam int LAST_STEP = STEPS - 1;

  logic clk;
  logic rst_n = 1'b0;
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic gate_en = 1'b0;
  logic drain_en = 1'b1;
  arr_ctl_t ctl = '0;
  logic [HARNESS_ROWS-1:0][SLICE_BITS-1:0] a_slice = '0;
  logic [HARNESS_ROWS-1:0][SLICE_BITS-1:0] b_slice = '0;
  logic [EVENTS-1:0] event_hit;

  mxu_fv_arr #(
      .ROWS (HARNESS_ROWS),
      .COLS (HARNESS_COLS),
      .LANES(HARNESS_LANES)
  ) u_harness (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_gate_en (gate_en),
      .i_drain_en(drain_en),
      .i_arr_ctl (ctl),
      .i_a_slice (a_slice),
      .i_b_slice (b_slice),
      .o_event   (event_hit)
  );

  // OPERANDS
  // Extremes and zeros are drawn often, because they reach Booth's edge digits
  // and the zero-digit gating.
  function automatic logic [7:0] pick_byte();
    int unsigned draw;
    draw = $urandom_range(99);
    if (draw < 15) return 8'h80;
    if (draw < 25) return 8'h00;
    if (draw < 32) return 8'hFF;
    if (draw < 38) return 8'h7F;
    if (draw < 44) return 8'h88;
    if (draw < 50) return 8'h08;
    return 8'($urandom_range(255));
  endfunction

  function automatic fmt_e pick_fmt();
    int unsigned draw;
    draw = $urandom_range(99);
    if (draw < 35) return FMT_INT8;
    if (draw < 70) return FMT_INT4;
    if (draw < 85) return FMT_E4M3;
    return FMT_E5M2;
  endfunction

  int unsigned count[EVENTS];
  int cycle;
  int gap;
  logic zero_step;
  logic can_chain;
  int unsigned lemma_checks;

  initial begin
    for (int e = 0; e < EVENTS; e++) count[e] = 0;
    lemma_checks = 0;
    gap = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // Exhaustive sweep: every operand pair in every lane, format and sign mode, so
    // the lane and placement lemmas hold for every input and not only for a sample.
    for (int mode = 0; mode < SWEEP_MODES; mode++) begin
      for (int pair = 0; pair < 65536; pair++) begin
        @(posedge clk);
        #1;
        ctl.valid = 1'b1;
        ctl.store = 1'b0;
        ctl.step = step_t'(pair % STEPS);
        ctl.fmt = fmt_e'(mode / 4);
        ctl.a_signed = mode[0];
        ctl.b_signed = mode[1];
        ctl.chain_start = 1'b1;
        // A rows take one byte of the pair and B columns the XOR of both, so
        // every lane of every cell sees each operand pair exactly once.
        a_slice[0] = {~pair[7:0], pair[7:0]};
        a_slice[1] = {pair[15:8] ^ 8'h5A, pair[15:8]};
        b_slice[0] = {pair[7:0] ^ pair[15:8] ^ 8'hA5, pair[7:0] ^ pair[15:8]};
        b_slice[1] = {~(pair[7:0] ^ pair[15:8]), pair[7:0] ^ pair[15:8] ^ 8'h33};
        gate_en = pair[4];
        if (u_harness.step_r) lemma_checks++;
      end
    end
    @(posedge clk);
    #1;
    if (u_harness.step_r) lemma_checks++;
    ctl = '0;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      for (int e = 0; e < EVENTS; e++) begin
        if (event_hit[e]) count[e]++;
      end
      #1;

      // Ops of 16 steps, chained or apart, and idle cycles with random fields
      can_chain = ctl.valid && !ctl.store && (ctl.step == step_t'(LAST_STEP)) &&
          (ctl.fmt inside {FMT_INT8, FMT_INT4});
      if (!rst_n) begin
        ctl = '0;
      end else if (ctl.valid && ctl.step != step_t'(LAST_STEP)) begin
        ctl.step = ctl.step + 1'b1;
      end else if ($urandom_range(99) < 3) begin
        ctl = arr_ctl_t'($bits(arr_ctl_t)'($urandom));
        ctl.valid = 1'b0;
      end else if (gap == 0 && $urandom_range(99) < 80) begin
        ctl.valid = 1'b1;
        ctl.step = '0;
        ctl.store = $urandom_range(99) < 5;
        ctl.chain_start = ctl.store || !can_chain || ($urandom_range(99) < 40);
        if (ctl.chain_start) ctl.fmt = pick_fmt();
        ctl.a_signed = 1'($urandom_range(1));
        ctl.b_signed = 1'($urandom_range(1));
        gap = ($urandom_range(99) < 30) ? $urandom_range(3) : 0;
      end else begin
        ctl.valid = 1'b0;
        if (gap > 0) gap--;
      end

      zero_step = $urandom_range(99) < 10;
      for (int row = 0; row < HARNESS_ROWS; row++) begin
        for (int lane = 0; lane < HARNESS_LANES; lane++) begin
          a_slice[row][8*lane+:8] = zero_step ? 8'h00 : pick_byte();
          b_slice[row][8*lane+:8] = pick_byte();
        end
      end
      if ($urandom_range(99) < 5) gate_en = !gate_en;
      drain_en = $urandom_range(99) < 90;
      // A reset also drops the op in flight, as the sequencer does. The tile file register
      // still holds a step in the first reset cycle, so half the resets keep the step drawn.
      rst_n = $urandom_range(9999) >= 5;
      if (!rst_n && $urandom_range(1) == 0) ctl = '0;
    end

    for (int e = 0; e < EVENTS; e++) begin
      $display("tb_fv_arr: event %0d seen %0d times", e, count[e]);
      if (count[e] == 0) begin
        $fatal(1, "RESULT: FAIL tb_fv_arr event %0d never seen", e);
      end
    end
    if (lemma_checks < SWEEP_MODES * 65536) begin
      $fatal(1, "RESULT: FAIL tb_fv_arr lane lemma checked %0d times", lemma_checks);
    end
    $display("RESULT: PASS tb_fv_arr");
    $finish;
  end

endmodule
