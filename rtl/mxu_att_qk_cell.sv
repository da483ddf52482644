// Score cell: two FP8 products a step, summed exactly into a carry-save window.
(* keep_hierarchy *)
module mxu_att_qk_cell
  import mxu_att_qk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_scan_en,  // every gated clock runs
    input logic i_gate_en,

    input logic i_busy,    // a step is in the product or the accumulate stage
    input logic i_step,    // accumulate stage
    input logic i_load,    // first step of a block
    input logic i_capture, // the drain register takes the finished sums

    input fp8_opnd_t [PAIR-1:0] i_q,
    input fp8_opnd_t [PAIR-1:0] i_k,

    output acc_t o_sum,
    output acc_t o_carry
);

  typedef struct packed {
    logic                    neg;
    logic [PROD_W-1:0]       mag;
    logic [PROD_SHIFT_W-1:0] shift;
  } prod_t;

  // CLOCKS
  // With gating off both gates stay open and the enables below hold the registers.
  logic acc_clk;
  logic drain_clk;

  mxu_clkgate u_acc_gate (
      .i_clk    (i_clk),
      .i_en     (!i_gate_en || i_busy),
      .i_test_en(i_scan_en),
      .o_gclk   (acc_clk)
  );

  mxu_clkgate u_drain_gate (
      .i_clk    (i_clk),
      .i_en     (!i_gate_en || i_capture),
      .i_test_en(i_scan_en),
      .o_gclk   (drain_clk)
  );

  // PRODUCTS
  prod_t [PAIR-1:0] prod_nxt;
  prod_t [PAIR-1:0] prod_r;

  always_comb begin
    for (int e = 0; e < PAIR; e++) begin
      prod_nxt[e].mag   = PROD_W'(i_q[e].sig) * PROD_W'(i_k[e].sig);
      prod_nxt[e].shift = PROD_SHIFT_W'(i_q[e].shift) + PROD_SHIFT_W'(i_k[e].shift);
      prod_nxt[e].neg   = (i_q[e].sign ^ i_k[e].sign) && i_q[e].sig != '0 && i_k[e].sig != '0;
    end
  end

  always_ff @(posedge acc_clk) begin
    prod_r <= prod_nxt;
  end

  // PLACEMENT
  // A negative product enters inverted, and its +1 fills bit 0 of a carry vector.
  acc_t [PAIR-1:0] placed;

  always_comb begin
    for (int e = 0; e < PAIR; e++) begin
      placed[e] = (acc_t'(prod_r[e].mag) << prod_r[e].shift) ^ {ACC_W{prod_r[e].neg}};
    end
  end

  // ACCUMULATE
  acc_t sum_r;
  acc_t carry_r;
  acc_t sum_in;
  acc_t carry_in;
  acc_t first_sum;
  acc_t first_carry;
  acc_t sum_nxt;
  acc_t carry_nxt;

  assign sum_in = i_load ? '0 : sum_r;
  assign carry_in = i_load ? '0 : carry_r;

  assign first_sum = sum_in ^ carry_in ^ placed[0];
  assign first_carry = {
    (sum_in[ACC_W-2:0] & carry_in[ACC_W-2:0]) | (sum_in[ACC_W-2:0] & placed[0][ACC_W-2:0]) |
        (carry_in[ACC_W-2:0] & placed[0][ACC_W-2:0]),
    prod_r[0].neg
  };
  assign sum_nxt = first_sum ^ first_carry ^ placed[1];
  assign carry_nxt = {
    (first_sum[ACC_W-2:0] & first_carry[ACC_W-2:0]) |
        (first_sum[ACC_W-2:0] & placed[1][ACC_W-2:0]) |
        (first_carry[ACC_W-2:0] & placed[1][ACC_W-2:0]),
    prod_r[1].neg
  };

  always_ff @(posedge acc_clk) begin
    if (i_step) begin
      sum_r   <= sum_nxt;
      carry_r <= carry_nxt;
    end
  end

  // DRAIN REGISTER
  acc_t drain_sum_r;
  acc_t drain_carry_r;

  always_ff @(posedge drain_clk) begin
    if (i_capture) begin
      drain_sum_r   <= sum_r;
      drain_carry_r <= carry_r;
    end
  end

  assign o_sum   = drain_sum_r;
  assign o_carry = drain_carry_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reference sum of the block from the registered products, kept on the free clock.
  acc_t step_exact;
  acc_t exact_r;
  acc_t drain_exact_r;
  logic exact_known_r;
  logic drain_known_r;

  always_comb begin
    step_exact = '0;
    for (int e = 0; e < PAIR; e++) begin
      if (prod_r[e].neg) begin
        step_exact -= acc_t'(prod_r[e].mag) << prod_r[e].shift;
      end else begin
        step_exact += acc_t'(prod_r[e].mag) << prod_r[e].shift;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exact_known_r <= 1'b0;
      drain_known_r <= 1'b0;
    end else begin
      if (i_step && i_load) begin
        exact_known_r <= 1'b1;
      end
      if (i_capture) begin
        drain_known_r <= exact_known_r;
      end
    end
    if (i_step) begin
      exact_r <= (i_load ? '0 : exact_r) + step_exact;
    end
    if (i_capture) begin
      drain_exact_r <= exact_r;
    end
  end

  a_window_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      exact_known_r |-> sum_r + carry_r == exact_r);

  a_drain_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drain_known_r |-> drain_sum_r + drain_carry_r == drain_exact_r);

  a_step_clocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step |-> i_busy);

  a_load_is_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> i_step);

  a_capture_not_step_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_capture |-> !(i_step && !i_load));
`endif

endmodule
