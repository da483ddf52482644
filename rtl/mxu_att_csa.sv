// Carry-save tree of 3:2 counters that reduces ROWS addends to a sum and a carry row.
module mxu_att_csa #(
    parameter int ROWS  = 3,
    parameter int WIDTH = 8
) (
    input  logic [ ROWS-1:0][WIDTH-1:0] i_rows,
    output logic [WIDTH-1:0]            o_sum,
    output logic [WIDTH-1:0]            o_carry
);

  function automatic int rows_after(input int height);
    return 2 * (height / 3) + height % 3;
  endfunction

  function automatic int levels_to_two(input int height);
    int count;
    int levels;
    count  = height;
    levels = 0;
    while (count > 2) begin
      count = rows_after(count);
      levels++;
    end
    return levels;
  endfunction

  localparam int LEVELS = levels_to_two(ROWS);

  // TREE
  // Every level takes the rows in groups of three from row 0 up and passes a remainder of one
  // or two rows through. Carries leave at the top bit, so the sum is modulo 2^WIDTH.
  always_comb begin
    logic [ROWS-1:0][WIDTH-1:0] level;
    logic [ROWS-1:0][WIDTH-1:0] next;
    int count;
    int fill;
    level = i_rows;
    count = ROWS;
    for (int step = 0; step < LEVELS; step++) begin
      next = '0;
      fill = 0;
      for (int k = 0; k < ROWS; k += 3) begin
        if (k + 2 < count) begin
          next[fill] = level[k] ^ level[k+1] ^ level[k+2];
          next[fill+1] = ((level[k] & level[k+1]) | (level[k] & level[k+2])
              | (level[k+1] & level[k+2])) << 1;
          fill += 2;
        end else if (k < count) begin
          next[fill] = level[k];
          fill += 1;
          if (k + 1 < count) begin
            next[fill] = level[k+1];
            fill += 1;
          end
        end
      end
      level = next;
      count = rows_after(count);
    end
    o_sum   = level[0];
    o_carry = level[1];
  end

  // ASSERTIONS
  if (ROWS < 2) begin : g_rows_check
    $error("mxu_att_csa needs at least two rows");
  end

endmodule
