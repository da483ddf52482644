// Chunk rotator built as a logarithmic shifter.
module mxu_trf_rot #(
    parameter int CHUNKS = 16,
    parameter int WIDTH = 32,
    parameter bit TOWARD_HIGH = 1'b1,  // output chunk i takes input chunk i - amount
    localparam int AMOUNT_W = $clog2(CHUNKS)
) (
    input  logic [  CHUNKS-1:0][WIDTH-1:0] i_data,
    input  logic [AMOUNT_W-1:0]            i_amount,
    output logic [  CHUNKS-1:0][WIDTH-1:0] o_data
);

  logic [AMOUNT_W:0][CHUNKS-1:0][WIDTH-1:0] stage;

  assign stage[0] = i_data;

  // STAGES
  // Stage k moves every chunk by 2^k places when bit k of the amount is set.
  for (genvar k = 0; k < AMOUNT_W; k++) begin : g_stage
    for (genvar i = 0; i < CHUNKS; i++) begin : g_chunk
      localparam int STRIDE = TOWARD_HIGH ? CHUNKS - (1 << k) : 1 << k;
      localparam int FROM = (i + STRIDE) % CHUNKS;
      assign stage[k+1][i] = i_amount[k] ? stage[k][FROM] : stage[k][i];
    end
  end

  assign o_data = stage[AMOUNT_W];

  // PARAMETER CHECK
  if (CHUNKS != (1 << AMOUNT_W)) begin : g_bad_chunks
    $error("CHUNKS must be a power of two");
  end

endmodule
