// Integrated clock gate wrapper, latch on the low phase.
module mxu_clkgate (
    input  logic i_clk,
    input  logic i_en,
    input  logic i_test_en,
    output logic o_gclk
);

  // BEHAVIOURAL MODEL
  // The flow maps this body to the library clock-gate cell.
  logic en_latched;

  always_latch begin
    if (!i_clk) begin
      en_latched = i_en || i_test_en;
    end
  end

  assign o_gclk = i_clk && en_latched;

endmodule
