module tb_fpal;
  import mxu_pkg::*;
  import mxu_dp_pkg::*;
  import mxu_dp_model_pkg::*;

  localparam int K_BYTES = STEPS * LANES;
  localparam int SLICE_BITS = LANES * 8;
  localparam int N_RANDOM_OPS = 600;

  typedef struct packed {
    arr_ctl_t ctl;
    logic [SLICE_BITS-1:0] a_slice;
    logic [SLICE_BITS-1:0] b_slice;
  } beat_t;

  typedef struct {
    int cycle;
    int op;
    string name;
    fmt_e fmt;
    win_t window;
    fp_side_t side;
  } fp_check_t;

  logic clk;
  logic rst_n;
  int cycle;

  beat_t beat;
  pe_ctl_t pe_ctl;
  a_opnd_t [0:0] a_opnd;
  b_opnd_t [0:0] b_opnd;
  pe_ctl_t pe_ctl_r;
  a_opnd_t a_opnd_r;
  b_opnd_t b_opnd_r;
  pe_out_t pe;

  // DESIGN
  mxu_unpk #(
      .ROWS (1),
      .COLS (1),
      .LANES(LANES)
  ) u_unpk (
      .i_arr_ctl(beat.ctl),
      .i_a_slice(beat.a_slice),
      .i_b_slice(beat.b_slice),
      .o_pe_ctl (pe_ctl),
      .o_a_opnd (a_opnd),
      .o_b_opnd (b_opnd)
  );

  // Stand-in for the step control and operand registers of mxu_arr, which has no 1x1 build
  // because it drains row pairs.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pe_ctl_r <= '0;
    end else begin
      pe_ctl_r <= pe_ctl;
    end
    if (pe_ctl.valid) begin
      a_opnd_r <= a_opnd[0];
      b_opnd_r <= b_opnd[0];
    end
  end

  mxu_pe #(
      .LANES(LANES)
  ) u_pe (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_gate_en(1'b1),
      .i_scan_en(1'b0),
      .i_valid  (pe_ctl_r.valid),
      .i_load   (pe_ctl_r.load),
      .i_fp     (pe_ctl_r.fp),
      .i_a      (a_opnd_r),
      .i_b      (b_opnd_r),
      .o_pe     (pe)
  );

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 60000) begin
      $display("RESULT: FAIL tb_fpal watchdog at cycle %0d", cycle);
      $fatal(1, "tb_fpal failed");
    end
  end

  function automatic void fail(string reason);
    $display("RESULT: FAIL tb_fpal %s at cycle %0d", reason, cycle);
    $fatal(1, "tb_fpal failed");
  endfunction

  // STIMULUS
  // Kept in a class, whose methods are compiled once rather than expanded at every call.
  class fpal_stimulus;
    beat_t script[$];
    fp_check_t checks[$];
    int op_count;
    int start_cycle;

    function new(int first_cycle);
      start_cycle = first_cycle;
    endfunction
    int seen_nan;
    int seen_invalid;
    int seen_pos_inf;
    int seen_neg_inf;
    int seen_neg_zero;
    int seen_cancel;

    task automatic add_op(string name, fmt_e fmt, row_data_t a_row, row_data_t b_row);
      arr_ctl_t  ctl;
      fp_check_t check;

      ctl = '0;
      ctl.valid = 1'b1;
      ctl.fmt = fmt;
      ctl.chain_start = 1'b1;
      for (int step = 0; step < STEPS; step++) begin
        beat_t next;
        next.ctl = ctl;
        next.ctl.step = step_t'(step);
        next.a_slice = a_row[SLICE_BITS*step+:SLICE_BITS];
        next.b_slice = b_row[SLICE_BITS*step+:SLICE_BITS];
        script.push_back(next);
      end

      check.cycle = start_cycle + script.size() - STEPS + 17;
      check.op = op_count;
      check.name = name;
      check.fmt = fmt;
      check.window = dp_model::dot(a_row, b_row, K_BYTES, fmt, 1'b1, 1'b1);
      check.side = dp_model::side(a_row, b_row, K_BYTES, fmt);
      checks.push_back(check);

      if (check.side.nan_in) seen_nan++;
      if (check.side.invalid) seen_invalid++;
      if (check.side.pos_inf) seen_pos_inf++;
      if (check.side.neg_inf) seen_neg_inf++;
      if (check.side.all_neg_zero) seen_neg_zero++;
      if (check.window == '0 && check.side.max_exp != '0) seen_cancel++;
      op_count++;
    endtask

    task automatic add_idle(int cycles);
      beat_t idle;
      idle = '0;
      for (int i = 0; i < cycles; i++) begin
        idle.a_slice = SLICE_BITS'($urandom);
        idle.b_slice = SLICE_BITS'($urandom);
        script.push_back(idle);
      end
    endtask

    function automatic logic [7:0] random_finite(fmt_e fmt);
      logic [7:0] x;
      do begin
        x = 8'($urandom);
      end while (dp_model::fp8_decode(
          x, fmt
      ).nan || dp_model::fp8_decode(
          x, fmt
      ).infinity);
      return x;
    endfunction

    function automatic row_data_t fill(logic [7:0] x);
      row_data_t row;
      for (int k = 0; k < ROW_BYTES; k++) row[8*k+:8] = x;
      return row;
    endfunction

    // A nonzero, non-NaN byte with the given exponent field and a random sign and mantissa
    function automatic logic [7:0] exponent_byte(fmt_e fmt, int exp_field);
      int man_bits;
      logic [7:0] x;
      man_bits = (fmt == FMT_E5M2) ? 2 : 3;
      do begin
        x = {1'($urandom), 7'(exp_field << man_bits)} | 8'($urandom_range(0, (1 << man_bits) - 1));
      end while (dp_model::fp8_decode(x, fmt).nan || dp_model::fp8_decode(x, fmt).zero);
      return x;
    endfunction

    // Every pair of exponent fields, one product per op, in a lane and step that move.
    task automatic placement_sweep(fmt_e fmt);
      int exp_max;
      exp_max = (fmt == FMT_E5M2) ? 30 : 15;
      for (int exp_a = 0; exp_a <= exp_max; exp_a++) begin
        for (int exp_b = 0; exp_b <= exp_max; exp_b++) begin
          row_data_t a_row;
          row_data_t b_row;
          int k;
          a_row = '0;
          b_row = '0;
          k = (exp_a * 7 + exp_b * 3) % K_BYTES;
          a_row[8*k+:8] = exponent_byte(fmt, exp_a);
          b_row[8*k+:8] = exponent_byte(fmt, exp_b);
          add_op("placement", fmt, a_row, b_row);
        end
      end
    endtask

    task automatic special_values(fmt_e fmt);
      row_data_t a_row;
      row_data_t b_row;
      logic [7:0] nan;
      logic [7:0] max_pos;
      logic [7:0] one;
      nan = (fmt == FMT_E5M2) ? 8'h7E : 8'h7F;
      max_pos = (fmt == FMT_E5M2) ? 8'h7B : 8'h7E;
      one = (fmt == FMT_E5M2) ? 8'h3C : 8'h38;

      // NaN in A, then in B against zero, then a clean op that must clear the flag
      a_row = fill(one);
      b_row = fill(one);
      a_row[8*5+:8] = nan;
      add_op("nan in A", fmt, a_row, b_row);
      a_row = '0;
      b_row = fill(one);
      b_row[8*63+:8] = nan | 8'h80;
      add_op("nan times zero", fmt, a_row, b_row);
      add_op("clean after nan", fmt, fill(one), fill(one));

      // every product -0, then one +0 among them, then -0 x -0
      add_op("all -0", fmt, fill(8'h80), fill(one));
      a_row = fill(8'h80);
      a_row[8*17+:8] = 8'h00;
      add_op("one +0 among -0", fmt, a_row, fill(one));
      add_op("-0 times -0", fmt, fill(8'h80), fill(8'h80));

      // maxima cancelling to an exact zero
      a_row = fill(max_pos);
      b_row = '0;
      for (int k = 0; k < K_BYTES; k++) b_row[8*k+:8] = (k % 2 == 0) ? max_pos : (max_pos | 8'h80);
      add_op("maxima cancel", fmt, a_row, b_row);

      // largest sums of both signs, smallest subnormal product
      add_op("max sum", fmt, fill(max_pos), fill(max_pos));
      add_op("min sum", fmt, fill(max_pos), fill(max_pos | 8'h80));
      a_row = '0;
      b_row = '0;
      a_row[8*40+:8] = 8'h01;
      b_row[8*40+:8] = 8'h81;
      add_op("smallest subnormal", fmt, a_row, b_row);

      if (fmt == FMT_E5M2) begin
        // +inf, -inf, inf x 0, opposite infinities, inf x NaN
        a_row = fill(one);
        a_row[8*3+:8] = 8'h7C;
        add_op("+inf", fmt, a_row, fill(one));
        add_op("-inf", fmt, a_row, fill(one | 8'h80));
        a_row = '0;
        a_row[8*9+:8] = 8'hFC;
        add_op("inf times zero", fmt, a_row, '0);
        a_row = fill(one);
        a_row[8*9+:8] = 8'hFC;
        a_row[8*10+:8] = 8'h7C;
        add_op("opposite infinities", fmt, a_row, fill(one));
        a_row = fill(one);
        b_row = fill(one);
        a_row[8*20+:8] = 8'h7C;
        b_row[8*20+:8] = 8'h7F;
        add_op("inf times nan", fmt, a_row, b_row);
      end else begin
        // S.1111.110 is finite in E4M3 and S.1111.111 is NaN
        add_op("E4M3 top finite", fmt, fill(8'hFE), fill(8'h7E));
        add_op("E4M3 NaN only", fmt, fill(8'hFF), fill(8'h7E));
      end
    endtask

    task automatic random_ops();
      for (int i = 0; i < N_RANDOM_OPS; i++) begin
        fmt_e fmt;
        row_data_t a_row;
        row_data_t b_row;
        int mode;
        fmt  = ($urandom_range(0, 1) == 0) ? FMT_E4M3 : FMT_E5M2;
        mode = $urandom_range(0, 3);
        for (int k = 0; k < K_BYTES; k++) begin
          a_row[8*k+:8] = (mode == 0) ? 8'($urandom) : random_finite(fmt);
          b_row[8*k+:8] = (mode == 1 && $urandom_range(0, 15) == 0) ? 8'($urandom) :
              random_finite(fmt);
          if (mode == 2 && $urandom_range(0, 1) == 0) a_row[8*k+:8] = {1'($urandom), 7'd0};
        end
        if ($urandom_range(0, 7) == 0) add_idle($urandom_range(1, 3));
        add_op("random", fmt, a_row, b_row);
      end
    endtask

  endclass

  fpal_stimulus stim;
  int checks_done;

  // MAIN
  initial begin
    cycle = 0;
    rst_n = 1'b0;
    beat  = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    stim = new(cycle);
    stim.special_values(FMT_E4M3);
    stim.special_values(FMT_E5M2);
    stim.placement_sweep(FMT_E4M3);
    stim.placement_sweep(FMT_E5M2);
    stim.random_ops();
    stim.add_idle(24);

    foreach (stim.script[i]) begin
      if (cycle != stim.start_cycle + i) fail("script out of step");
      if (stim.checks.size() > 0 && stim.checks[0].cycle == cycle) begin
        fp_check_t check;
        win_t window;
        check  = stim.checks.pop_front();
        window = win_t'(pe.sum + pe.carry);
        if (window !== check.window) begin
          fail($sformatf(
               "op %0d (%s, %s) window %h expected %h",
               check.op,
               check.name,
               check.fmt.name(),
               window,
               check.window
               ));
        end
        if (pe.side !== check.side) begin
          fail($sformatf(
               "op %0d (%s, %s) side %h expected %h",
               check.op,
               check.name,
               check.fmt.name(),
               pe.side,
               check.side
               ));
        end
        checks_done++;
      end
      beat = stim.script[i];
      @(negedge clk);
    end

    if (stim.checks.size() != 0 || checks_done != stim.op_count) fail("checks never ran");
    if (stim.seen_nan == 0 || stim.seen_invalid == 0 || stim.seen_pos_inf == 0 ||
        stim.seen_neg_inf == 0 || stim.seen_neg_zero == 0 || stim.seen_cancel == 0) begin
      fail("a special case was never produced");
    end
    $display("%0d FP ops checked", checks_done);
    $display("RESULT: PASS tb_fpal");
    $finish;
  end

endmodule
