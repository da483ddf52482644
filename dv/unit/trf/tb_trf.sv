// Unit testbench of the input tile file against a plain array of rows.
module tb_trf;
  import mxu_pkg::*;

  parameter int TB_ROWS = mxu_pkg::ROWS;
  parameter int TB_LANES = mxu_pkg::LANES;

  localparam int SLICE_BITS = TB_LANES * 8;
  localparam int ROW_BITS = STEPS * SLICE_BITS;
  localparam int RANDOM_CYCLES = 20000;
  localparam int WATCHDOG_CYCLES = 200000;

  typedef logic [ROW_BITS-1:0] row_t;
  typedef logic [TB_ROWS-1:0][SLICE_BITS-1:0] slice_t;

  typedef struct {
    arr_ctl_t           ctl;
    slice_t             a;
    slice_t             b;
    logic [TB_ROWS-1:0] a_known;
    logic [TB_ROWS-1:0] b_known;
  } expect_t;

  logic     clk = 1'b0;
  logic     rst_n;
  arr_ctl_t arr_ctl;
  trf_wr_t  wr;
  arr_ctl_t out_ctl;
  slice_t   a_slice;
  slice_t   b_slice;

  always #5 clk = !clk;

  mxu_trf #(
      .ROWS (TB_ROWS),
      .LANES(TB_LANES)
  ) u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_arr_ctl(arr_ctl),
      .i_wr     (wr),
      .o_arr_ctl(out_ctl),
      .o_a_slice(a_slice),
      .o_b_slice(b_slice)
  );

  // REFERENCE
  row_t    ref_rows      [N_IN_TILES][TB_ROWS];
  bit      ref_known     [N_IN_TILES][TB_ROWS];
  expect_t pending;
  bit      pending_valid;
  int      cycle;
  int      a_checks;
  int      b_checks;
  int      ctl_checks;

  task automatic fail(input string reason);
    $display("RESULT: FAIL tb_trf %s", reason);
    $fatal(1, "tb_trf: %s", reason);
  endtask

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog expired");
    end
  end

  function automatic row_t random_row();
    row_t row;
    for (int w = 0; w < ROW_BITS / 32; w++) begin
      row[w*32+:32] = $urandom;
    end
    return row;
  endfunction

  function automatic arr_ctl_t random_ctl(input int unsigned a_tile, input int unsigned b_tile,
                                          input int unsigned step, input bit store);
    arr_ctl_t ctl;
    ctl        = arr_ctl_t'({$urandom, $urandom});
    ctl.valid  = 1'b1;
    ctl.store  = store;
    ctl.a_tile = in_tile_t'(a_tile);
    ctl.b_tile = in_tile_t'(b_tile);
    ctl.step   = step_t'(step);
    return ctl;
  endfunction

  // CHECK AND DRIVE, once a cycle on the falling edge
  // The outputs checked here belong to the inputs driven one cycle earlier.
  task automatic tick(input arr_ctl_t ctl, input trf_wr_t row_wr);
    @(negedge clk);
    if (!rst_n) begin
      if (out_ctl.valid !== 1'b0) fail("arr_ctl valid during reset");
    end else if (pending_valid) begin
      if (out_ctl !== pending.ctl) fail($sformatf("arr_ctl %h, expected %h", out_ctl, pending.ctl));
      ctl_checks++;
      for (int r = 0; r < TB_ROWS; r++) begin
        if (pending.a_known[r]) begin
          if (a_slice[r] !== pending.a[r]) begin
            fail($sformatf(
                 "A tile %0d step %0d row %0d: %h, expected %h",
                 pending.ctl.a_tile,
                 pending.ctl.step,
                 r,
                 a_slice[r],
                 pending.a[r]
                 ));
          end
          a_checks++;
        end
        if (pending.b_known[r] && !pending.ctl.store) begin
          if (b_slice[r] !== pending.b[r]) begin
            fail($sformatf(
                 "B tile %0d step %0d row %0d: %h, expected %h",
                 pending.ctl.b_tile,
                 pending.ctl.step,
                 r,
                 b_slice[r],
                 pending.b[r]
                 ));
          end
          b_checks++;
        end
      end
    end else begin
      if (out_ctl.valid !== 1'b0) fail("arr_ctl valid with no read");
    end

    arr_ctl = ctl;
    wr = row_wr;

    // expectation of the read, then the write into the reference
    pending_valid = rst_n && ctl.valid;
    pending.ctl = ctl;
    for (int r = 0; r < TB_ROWS; r++) begin
      pending.a[r]       = ref_rows[ctl.a_tile][r][ctl.step*SLICE_BITS+:SLICE_BITS];
      pending.b[r]       = ref_rows[ctl.b_tile][r][ctl.step*SLICE_BITS+:SLICE_BITS];
      pending.a_known[r] = ref_known[ctl.a_tile][r];
      pending.b_known[r] = ref_known[ctl.b_tile][r];
    end
    if (rst_n && row_wr.valid) begin
      ref_rows[row_wr.tile][row_wr.row]  = row_wr.data[ROW_BITS-1:0];
      ref_known[row_wr.tile][row_wr.row] = 1'b1;
    end
  endtask

  function automatic trf_wr_t make_wr(input int unsigned tile, input int unsigned row);
    trf_wr_t row_wr;
    row_wr       = '0;
    row_wr.valid = 1'b1;
    row_wr.tile  = in_tile_t'(tile);
    row_wr.row   = row_idx_t'(row);
    row_wr.data  = row_data_t'(random_row());
    return row_wr;
  endfunction

  // Random traffic. A write never goes to a tile that the same cycle reads.
  task automatic random_cycle(input int read_percent, input int write_percent);
    arr_ctl_t ctl;
    trf_wr_t row_wr;
    int unsigned tile;
    bit read_a;
    bit read_b;
    ctl    = '0;
    row_wr = '0;
    if ($urandom_range(99) < read_percent) begin
      ctl = random_ctl(
          $urandom_range(
              N_IN_TILES - 1
          ),
          $urandom_range(
              N_IN_TILES - 1
          ),
          $urandom_range(
              STEPS - 1
          ),
          $urandom_range(
              7) == 0
      );
    end
    if ($urandom_range(99) < write_percent) begin
      tile   = $urandom_range(N_IN_TILES - 1);
      read_a = ctl.valid && tile == int'(ctl.a_tile);
      read_b = ctl.valid && !ctl.store && tile == int'(ctl.b_tile);
      if (!read_a && !read_b) begin
        row_wr = make_wr(tile, $urandom_range(TB_ROWS - 1));
      end
    end
    tick(ctl, row_wr);
  endtask

  // One array slot: steps 0 to STEPS-1 on two tiles, back to back.
  task automatic read_slot(input int unsigned a_tile, input int unsigned b_tile, input bit store);
    for (int s = 0; s < STEPS; s++) begin
      tick(random_ctl(a_tile, b_tile, s, store), '0);
    end
  endtask

  task automatic forget_contents();
    for (int t = 0; t < N_IN_TILES; t++) begin
      for (int r = 0; r < TB_ROWS; r++) begin
        ref_known[t][r] = 1'b0;
      end
    end
  endtask

  initial begin
    int unsigned seed;
    int unsigned tile;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle         = 0;
    a_checks      = 0;
    b_checks      = 0;
    ctl_checks    = 0;
    pending_valid = 1'b0;
    forget_contents();

    // RESET, then reads in the first cycles after it
    rst_n   = 1'b0;
    arr_ctl = '0;
    wr      = '0;
    repeat (4) tick('0, '0);
    rst_n = 1'b1;
    tick(random_ctl(0, 1, 0, 1'b0), make_wr(2, 0));
    tick(random_ctl(2, 2, 3, 1'b0), '0);

    // FILL every row, reading tiles already filled
    for (int t = 0; t < N_IN_TILES; t++) begin
      for (int r = 0; r < TB_ROWS; r++) begin
        if (t > 0) begin
          tick(random_ctl(
               $urandom_range(t - 1), $urandom_range(t - 1), $urandom_range(STEPS - 1), 1'b0),
               make_wr(t, r));
        end else begin
          tick('0, make_wr(t, r));
        end
      end
    end

    // SLOTS on every tile pair, and a store slot
    for (int a = 0; a < N_IN_TILES; a++) begin
      read_slot(a, (a + 3) % N_IN_TILES, 1'b0);
    end
    read_slot(5, 5, 1'b0);
    read_slot(6, 0, 1'b1);

    // WRITE THEN READ in the next cycle
    for (int n = 0; n < 64; n++) begin
      tile = $urandom_range(N_IN_TILES - 1);
      tick('0, make_wr(tile, $urandom_range(TB_ROWS - 1)));
      tick(random_ctl(tile, $urandom_range(N_IN_TILES - 1), $urandom_range(STEPS - 1), 1'b0), '0);
    end

    // RANDOM TRAFFIC
    for (int n = 0; n < RANDOM_CYCLES; n++) begin
      random_cycle(80, 70);
    end

    // RESET IN MID-TRAFFIC, then an access in the first cycle after it
    random_cycle(100, 100);
    rst_n = 1'b0;
    forget_contents();
    repeat (3) tick('0, '0);
    rst_n = 1'b1;
    tick(random_ctl(3, 4, 7, 1'b0), make_wr(1, TB_ROWS - 1));
    tick(random_ctl(1, 1, 9, 1'b0), '0);
    for (int n = 0; n < RANDOM_CYCLES; n++) begin
      random_cycle(80, 70);
    end
    tick('0, '0);
    tick('0, '0);

    if (a_checks < RANDOM_CYCLES || b_checks < RANDOM_CYCLES / 2 ||
        ctl_checks < RANDOM_CYCLES) begin
      fail($sformatf("too few checks: %0d A, %0d B, %0d control", a_checks, b_checks, ctl_checks));
    end
    $display("tb_trf: %0d A slices, %0d B slices and %0d controls checked at ROWS=%0d LANES=%0d",
             a_checks, b_checks, ctl_checks, TB_ROWS, TB_LANES);
    $display("RESULT: PASS tb_trf");
    $finish;
  end

endmodule
