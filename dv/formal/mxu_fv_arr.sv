// Proof harness of the unpack stage and the array with a plain-product shadow sum per cell.
module mxu_fv_arr
  import mxu_pkg::*;
  import mxu_dp_pkg::*;
#(
    // The parameters shadow the package sizes so that reduced arrays build.
    /* verilator lint_off VARHIDDEN */
    parameter int ROWS = 2,
    parameter int COLS = 2,
    parameter int LANES = 2,
    /* verilator lint_on VARHIDDEN */
    localparam int SLICE_BITS = LANES * 8,
    localparam int EVENTS = 14
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_gate_en,
    input logic i_drain_en, // drain in the slot

    input arr_ctl_t                            i_arr_ctl,
    input logic     [ROWS-1:0][SLICE_BITS-1:0] i_a_slice,
    input logic     [ROWS-1:0][SLICE_BITS-1:0] i_b_slice,

    output logic [EVENTS-1:0] o_event
);

  localparam int EV_INT8 = 0;
  localparam int EV_INT4 = 1;
  localparam int EV_CONTINUE = 2;
  localparam int EV_GATED = 3;
  localparam int EV_FP = 4;
  localparam int EV_MIXED_SIGN = 5;
  localparam int EV_FP_CHAIN = 6;
  localparam int EV_FP_FAR = 7;
  localparam int EV_DRAIN_INT = 8;
  localparam int EV_DRAIN_FP = 9;
  localparam int EV_DRAIN_NEXT = 10;
  localparam int EV_DRAIN_REUSE = 11;
  localparam int EV_IDLE_AFTER_LAST = 12;
  localparam int EV_RESET_QUIET = 13;

  localparam int PAIRS = ROWS / 2;

  // CLOCK
  // The gated accumulator clock needs the multiclock flow, so in a proof the
  // clock comes from a source that toggles once per solver step.
  logic clk;

`ifdef FORMAL
  mxu_fv_clock u_clock (.o_clk(clk));
`else
  assign clk = i_clk;
`endif

  typedef logic signed [8:0] int9_t;
  typedef logic signed [17:0] int18_t;
  typedef logic [WORD_W-1:0] word_t;

  // DESIGN
  arr_ctl_t arr_ctl;
  pe_ctl_t pe_ctl;
  a_opnd_t [ROWS-1:0] a_opnd;
  b_opnd_t [COLS-1:0] b_opnd;
  drain_t drain;
  pe_out_t [ROWS/2-1:0][COLS-1:0] drain_bus;
  pe_out_t [ROWS-1:0][COLS-1:0] pe;

  mxu_unpk #(
      .ROWS (ROWS),
      .COLS (COLS),
      .LANES(LANES)
  ) u_unpk (
      .i_arr_ctl(i_arr_ctl),
      .i_a_slice(i_a_slice),
      .i_b_slice(i_b_slice),
      .o_pe_ctl (pe_ctl),
      .o_a_opnd (a_opnd),
      .o_b_opnd (b_opnd)
  );

  mxu_arr #(
      .ROWS (ROWS),
      .COLS (COLS),
      .LANES(LANES)
  ) u_arr (
      .i_clk      (clk),
      .i_rst_n    (i_rst_n),
      .i_gate_en  (i_gate_en),
      .i_scan_en  (1'b0),
      .i_drain    (drain),
      .i_arr_ctl  (i_arr_ctl),
      .i_pe_ctl   (pe_ctl),
      .i_a_opnd   (a_opnd),
      .i_b_opnd   (b_opnd),
      .o_arr_ctl  (arr_ctl),
      .o_drain_bus(drain_bus)
  );

  // Only the drain bus leaves the array, so the pair of each cell is read in place.
  for (genvar row = 0; row < ROWS; row++) begin : g_pe_row
    for (genvar col = 0; col < COLS; col++) begin : g_pe_col
      assign pe[row][col].sum   = u_arr.g_row[row].g_col[col].u_pe.sum_r;
      assign pe[row][col].carry = u_arr.g_row[row].g_col[col].u_pe.carry_r;
      assign pe[row][col].side  = u_arr.g_row[row].g_col[col].u_pe.u_fpal.side_r;
    end
  end

  // PLAIN PRODUCTS
  function automatic int9_t element(logic [7:0] bits, logic is_signed, logic nibble);
    if (nibble) begin
      return is_signed ? int9_t'($signed(bits[3:0])) : int9_t'({1'b0, bits[3:0]});
    end
    return is_signed ? int9_t'($signed(bits)) : int9_t'({1'b0, bits});
  endfunction

  // FP8 value as a signed significand times 2^(e - 1), e the effective biased
  // exponent. NaN and infinity count as zero, because the side data carries them.
  typedef struct packed {
    int9_t      significand;
    logic [4:0] exponent;     // e - 1, 0 to 29
  } fp_value_t;

  // The sign and the low mantissa bits do not move the exponent.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [4:0] fp_exponent(logic [7:0] bits, fmt_e fmt);
    logic [4:0] exp_field;
    exp_field = (fmt == FMT_E5M2) ? bits[6:2] : {1'b0, bits[6:3]};
    return (exp_field == 5'd0) ? 5'd0 : exp_field - 5'd1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic fp_value_t fp_value(logic [7:0] bits, fmt_e fmt);
    fp_value_t value;
    logic hidden;
    logic [3:0] magnitude;
    logic special;
    if (fmt == FMT_E5M2) begin
      hidden    = bits[6:2] != 5'd0;
      magnitude = {1'b0, hidden, bits[1:0]};
      special   = bits[6:2] == 5'd31;
    end else begin
      hidden    = bits[6:3] != 4'd0;
      magnitude = {hidden, bits[2:0]};
      special   = bits[6:0] == 7'h7F;
    end
    value.exponent = fp_exponent(bits, fmt);
    value.significand = special ? int9_t'(0) :
        bits[7] ? -int9_t'({1'b0, magnitude}) : int9_t'({1'b0, magnitude});
    return value;
  endfunction

  // An FP8 product is split at a multiple of four bits, as the window places it:
  // the lane value takes the low two bits of each exponent, the offset the rest.
  function automatic int18_t lane_value(logic [7:0] a, logic [7:0] b, fmt_e fmt, logic a_signed,
                                        logic b_signed);
    fp_value_t a_fp;
    fp_value_t b_fp;
    if (fmt == FMT_INT4) begin
      return int18_t'(element(a, a_signed, 1'b1)) * int18_t'(element(b, b_signed, 1'b1)) +
          int18_t'(element(a >> 4, a_signed, 1'b1)) * int18_t'(element(b >> 4, b_signed, 1'b1));
    end
    if (fmt == FMT_INT8) begin
      return int18_t'(element(a, a_signed, 1'b0)) * int18_t'(element(b, b_signed, 1'b0));
    end
    a_fp = fp_value(a, fmt);
    b_fp = fp_value(b, fmt);
    return (int18_t'(a_fp.significand) <<< a_fp.exponent[1:0]) *
        (int18_t'(b_fp.significand) <<< b_fp.exponent[1:0]);
  endfunction

  function automatic logic [3:0] lane_offset(logic [7:0] a, logic [7:0] b, fmt_e fmt);
    logic [4:0] a_exponent;
    logic [4:0] b_exponent;
    if (fmt == FMT_INT8 || fmt == FMT_INT4) begin
      return '0;
    end
    a_exponent = fp_exponent(a, fmt);
    b_exponent = fp_exponent(b, fmt);
    return 4'(a_exponent >> 2) + 4'(b_exponent >> 2);
  endfunction

  // SHADOW SUMS
  // The harness keeps its own copy of the raw step beside the operand registers.
  typedef logic [WIN_W-1:0] window_t;

  logic step_in;
  logic step_r;
  logic load_r;
  logic int_r;
  logic fp_r;
  // The tile fields of the copy are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  arr_ctl_t ctl_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ROWS-1:0][SLICE_BITS-1:0] a_raw_r;
  logic [ROWS-1:0][SLICE_BITS-1:0] b_raw_r;
  logic known_r;  // the pairs hold an INT chain that started in view
  logic known_fp_r;  // the pairs hold an FP op that started in view
  word_t [ROWS-1:0][COLS-1:0] shadow_r;
  window_t [ROWS-1:0][COLS-1:0] shadow_fp_r;
  int18_t [ROWS-1:0][COLS-1:0][LANES-1:0] lane_product;
  logic [ROWS-1:0][COLS-1:0][LANES-1:0][3:0] lane_shift;  // in units of four bits
  word_t [ROWS-1:0][COLS-1:0] step_sum;
  window_t [ROWS-1:0][COLS-1:0] step_sum_fp;

  assign step_in = i_arr_ctl.valid && !i_arr_ctl.store;
  assign load_r  = step_r && ctl_r.chain_start && (ctl_r.step == '0);
  assign int_r   = (ctl_r.fmt == FMT_INT8) || (ctl_r.fmt == FMT_INT4);
  assign fp_r    = !int_r;

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      step_r <= 1'b0;
    end else begin
      step_r <= step_in;
    end
  end

  always_ff @(posedge clk) begin
    if (step_in) begin
      ctl_r   <= i_arr_ctl;
      a_raw_r <= i_a_slice;
      b_raw_r <= i_b_slice;
    end
  end

  // Each product is formed once, so the lemma and the sums share it.
  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      for (int col = 0; col < COLS; col++) begin
        step_sum[row][col] = '0;
        step_sum_fp[row][col] = '0;
        for (int lane = 0; lane < LANES; lane++) begin
          lane_product[row][col][lane] = lane_value(
            a_raw_r[row][8*lane+:8],
            b_raw_r[col][8*lane+:8],
            ctl_r.fmt,
            ctl_r.a_signed,
            ctl_r.b_signed
          );
          lane_shift[row][col][lane] =
              lane_offset(a_raw_r[row][8*lane+:8], b_raw_r[col][8*lane+:8], ctl_r.fmt);
          step_sum[row][col] += word_t'(lane_product[row][col][lane]);
          step_sum_fp[row][col] += window_t'(lane_product[row][col][lane]) <<
              {lane_shift[row][col][lane], 2'b00};
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      known_r    <= 1'b0;
      known_fp_r <= 1'b0;
    end else if (step_r) begin
      known_r    <= int_r && (load_r || known_r);
      known_fp_r <= fp_r && (load_r || known_fp_r);
    end
  end

  always_ff @(posedge clk) begin
    if (step_r) begin
      for (int row = 0; row < ROWS; row++) begin
        for (int col = 0; col < COLS; col++) begin
          shadow_r[row][col] <= (load_r ? '0 : shadow_r[row][col]) + step_sum[row][col];
          shadow_fp_r[row][col] <= (load_r ? '0 : shadow_fp_r[row][col]) + step_sum_fp[row][col];
        end
      end
    end
  end

  // DRAIN SLOTS
  // The drain falls in t+18 of every op whose chain does not continue there. The enable is
  // free, so the proofs also see ops that end without a drain.
  logic last_r;  // the array ran the last step of an op
  logic chain_next;
  logic beat1_r;

  assign chain_next = step_r && !ctl_r.chain_start && (ctl_r.step == '0);

  always_comb begin
    drain       = '0;
    drain.valid = i_drain_en && last_r && !chain_next;
  end

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      last_r  <= 1'b0;
      beat1_r <= 1'b0;
    end else begin
      last_r  <= step_r && (ctl_r.step == step_t'(STEPS - 1));
      beat1_r <= drain.valid;
    end
  end

  // DRAIN COPIES
  // The harness keeps its own copy of every odd row and of its shadow sums from the drain
  // cycle, because the next op's step 0 can change both at the end of that cycle.
  pe_out_t [ROWS/2-1:0][COLS-1:0] odd_copy_r;
  word_t [ROWS/2-1:0][COLS-1:0] odd_shadow_r;
  window_t [ROWS/2-1:0][COLS-1:0] odd_shadow_fp_r;
  logic odd_known_r;
  logic odd_known_fp_r;
  logic copy_loaded_r;
  logic copy_changed_r;  // the last drain gave the copy a new value
  logic [COLS-1:0] odd_moved;

  always_comb begin
    for (int col = 0; col < COLS; col++) begin
      odd_moved[col] = 1'b0;
      for (int pair = 0; pair < PAIRS; pair++) begin
        if (pe[2*pair+1][col] != odd_copy_r[pair][col]) begin
          odd_moved[col] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      odd_known_r    <= 1'b0;
      odd_known_fp_r <= 1'b0;
      copy_loaded_r  <= 1'b0;
      copy_changed_r <= 1'b0;
    end else if (drain.valid) begin
      odd_known_r    <= known_r;
      odd_known_fp_r <= known_fp_r;
      copy_loaded_r  <= 1'b1;
      copy_changed_r <= copy_loaded_r && (|odd_moved);
    end
  end

  always_ff @(posedge clk) begin
    if (drain.valid) begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        for (int col = 0; col < COLS; col++) begin
          odd_copy_r[pair][col] <= pe[2*pair+1][col];
          odd_shadow_r[pair][col] <= shadow_r[2*pair+1][col];
          odd_shadow_fp_r[pair][col] <= shadow_fp_r[2*pair+1][col];
        end
      end
    end
  end

  // CHECK TERMS
  logic [ROWS-1:0][COLS-1:0] cell_ok;
  logic [ROWS-1:0][COLS-1:0] cell_fp_ok;

  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      for (int col = 0; col < COLS; col++) begin
        cell_ok[row][col] = word_t'(pe[row][col].sum + pe[row][col].carry) == shadow_r[row][col];
        cell_fp_ok[row][col] = pe[row][col].sum + pe[row][col].carry == shadow_fp_r[row][col];
      end
    end
  end

  // Per column, over every pair: the bus against the even row or the copy, and the bus
  // sum against the shadow of the row it carries.
  logic [COLS-1:0] bus_even_ok;
  logic [COLS-1:0] bus_odd_ok;
  logic [COLS-1:0] bus_even_exact;
  logic [COLS-1:0] bus_odd_exact;
  logic [COLS-1:0] bus_even_fp_exact;
  logic [COLS-1:0] bus_odd_fp_exact;

  always_comb begin
    for (int col = 0; col < COLS; col++) begin
      bus_even_ok[col] = 1'b1;
      bus_odd_ok[col] = 1'b1;
      bus_even_exact[col] = 1'b1;
      bus_odd_exact[col] = 1'b1;
      bus_even_fp_exact[col] = 1'b1;
      bus_odd_fp_exact[col] = 1'b1;
      for (int pair = 0; pair < PAIRS; pair++) begin
        window_t bus_value;
        bus_value = drain_bus[pair][col].sum + drain_bus[pair][col].carry;
        if (drain_bus[pair][col] != pe[2*pair][col]) bus_even_ok[col] = 1'b0;
        if (drain_bus[pair][col] != odd_copy_r[pair][col]) bus_odd_ok[col] = 1'b0;
        if (word_t'(bus_value) != shadow_r[2*pair][col]) bus_even_exact[col] = 1'b0;
        if (word_t'(bus_value) != odd_shadow_r[pair][col]) bus_odd_exact[col] = 1'b0;
        if (bus_value != shadow_fp_r[2*pair][col]) bus_even_fp_exact[col] = 1'b0;
        if (bus_value != odd_shadow_fp_r[pair][col]) bus_odd_fp_exact[col] = 1'b0;
      end
    end
  end

  // OPERAND REGISTERS AND STEP CONTROLS
  // A second decoder takes the raw slices that the harness held from the cycle before the
  // step, so every cell is compared with the decode of its own row and column. The expected
  // step controls come from the held op, not from this decoder.
  /* verilator lint_off UNUSEDSIGNAL */
  pe_ctl_t reference_ctl;
  /* verilator lint_on UNUSEDSIGNAL */
  a_opnd_t [ROWS-1:0] reference_a;
  b_opnd_t [COLS-1:0] reference_b;
  pe_ctl_t step_ctl;
  arr_ctl_t step_op;

  mxu_unpk #(
      .ROWS (ROWS),
      .COLS (COLS),
      .LANES(LANES)
  ) u_reference (
      .i_arr_ctl(ctl_r),
      .i_a_slice(a_raw_r),
      .i_b_slice(b_raw_r),
      .o_pe_ctl (reference_ctl),
      .o_a_opnd (reference_a),
      .o_b_opnd (reference_b)
  );

  assign step_ctl.valid = step_r;
  assign step_ctl.load  = load_r;
  assign step_ctl.fp    = step_r && fp_r;
  assign step_op        = step_r ? ctl_r : '0;

  logic quiet_r;  // reset seen and no array step since

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      quiet_r <= 1'b1;
    end else if (step_in) begin
      quiet_r <= 1'b0;
    end
  end

  logic [ROWS-1:0][COLS-1:0] operand_ok;
  logic [ROWS-1:0][COLS-1:0] control_ok;
  logic [ROWS-1:0][COLS-1:0] valid_low;
  logic [ROWS-1:0][COLS-1:0] control_low;
  logic op_ok;

  for (genvar row = 0; row < ROWS; row++) begin : g_stage_row
    for (genvar col = 0; col < COLS; col++) begin : g_stage_col
      pe_ctl_t cell_ctl;

      assign cell_ctl.valid = u_arr.g_row[row].g_col[col].u_pe.i_valid;
      assign cell_ctl.load = u_arr.g_row[row].g_col[col].u_pe.i_load;
      assign cell_ctl.fp = u_arr.g_row[row].g_col[col].u_pe.i_fp;
      assign operand_ok[row][col] = (u_arr.g_row[row].g_col[col].u_pe.i_a == reference_a[row]) &&
          (u_arr.g_row[row].g_col[col].u_pe.i_b == reference_b[col]);
      assign control_ok[row][col] = cell_ctl == step_ctl;
      assign valid_low[row][col] = !cell_ctl.valid;
      assign control_low[row][col] = cell_ctl == '0;
    end
  end

  assign op_ok = arr_ctl == step_op;

  // EVENTS
  logic far_product;

  always_comb begin
    far_product = 1'b0;
    for (int row = 0; row < ROWS; row++) begin
      for (int col = 0; col < COLS; col++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if ((lane_shift[row][col][lane] >= 4'd12) && (lane_product[row][col][lane] != '0)) begin
            far_product = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    o_event = '0;
    o_event[EV_INT8] = step_r && known_r && (ctl_r.fmt == FMT_INT8);
    o_event[EV_INT4] = step_r && known_r && (ctl_r.fmt == FMT_INT4);
    o_event[EV_CONTINUE] = step_r && int_r && !ctl_r.chain_start && (ctl_r.step == '0) && known_r;
    o_event[EV_GATED] = step_r && u_arr.g_row[0].g_col[0].u_pe.i_gate_en && int_r && known_r;
    o_event[EV_FP] = step_r && fp_r;
    o_event[EV_MIXED_SIGN] = step_r && int_r && (ctl_r.a_signed != ctl_r.b_signed) && known_r;
    o_event[EV_FP_CHAIN] = step_r && fp_r && !load_r && known_fp_r;
    o_event[EV_FP_FAR] = step_r && fp_r && far_product && known_fp_r;
    o_event[EV_DRAIN_INT] = drain.valid && known_r;
    o_event[EV_DRAIN_FP] = drain.valid && known_fp_r;
    o_event[EV_DRAIN_NEXT] = beat1_r && (odd_known_r || odd_known_fp_r) && (|odd_moved);
    o_event[EV_DRAIN_REUSE] = beat1_r && (odd_known_r || odd_known_fp_r) && copy_changed_r;
    o_event[EV_IDLE_AFTER_LAST] = last_r && !step_r && (known_r || known_fp_r);
    o_event[EV_RESET_QUIET] = i_rst_n && quiet_r;
  end

  // LANE LEMMA
  // Each lane pair of a step sums exactly to the plain lane product plus the
  // lane bias. The pair proofs assume it, so that no single query holds both
  // multipliers and the running sum.
  localparam int LEMMA_W = LANE_W + 1;

  logic [ROWS-1:0][COLS-1:0][LANES-1:0] lane_ok;

  for (genvar row = 0; row < ROWS; row++) begin : g_lemma_row
    for (genvar col = 0; col < COLS; col++) begin : g_lemma_col
      for (genvar lane = 0; lane < LANES; lane++) begin : g_lemma_lane
        logic [LEMMA_W-1:0] pair_value;
        logic [LEMMA_W-1:0] plain_value;

        assign pair_value = LEMMA_W'(u_arr.g_row[row].g_col[col].u_pe.lane_sum[lane]) +
            LEMMA_W'(u_arr.g_row[row].g_col[col].u_pe.lane_carry[lane]);
        assign plain_value = LEMMA_W'(lane_product[row][col][lane]) + LEMMA_W'(LANE_BIAS);
        assign lane_ok[row][col][lane] = pair_value == plain_value;
      end
    end
  end

  // PLACEMENT LEMMA
  // The two placed rows of a lane sum to the lane product at its offset, and a
  // lane with a zero operand has a zero product. The FP pair proofs cut the
  // placed rows loose and assume this in place of the lane lemma.
  logic [ROWS-1:0][COLS-1:0][LANES-1:0] placed_ok;

  for (genvar row = 0; row < ROWS; row++) begin : g_placed_row
    for (genvar col = 0; col < COLS; col++) begin : g_placed_col
      for (genvar lane = 0; lane < LANES; lane++) begin : g_placed_lane
        window_t placed_value;
        window_t plain_value;
        logic active;

        assign placed_value = u_arr.g_row[row].g_col[col].u_pe.placed[2*lane] +
            u_arr.g_row[row].g_col[col].u_pe.placed[2*lane+1];
        assign plain_value = window_t'(lane_product[row][col][lane]) <<
            {lane_shift[row][col][lane], 2'b00};
        assign active = u_arr.g_row[row].g_col[col].u_pe.lane_active[lane];
        assign placed_ok[row][col][lane] = (placed_value == plain_value) &&
            (active || (lane_product[row][col][lane] == '0));
      end
    end
  end

  // CARRY-SAVE LEMMA
  // Every level of the window tree and both accumulator levels keep the sum of
  // their rows modulo 2^WIN_W, for any rows. The solver takes 76-bit sums
  // through several levels at once too slowly, so the levels are proved one at a
  // time in their own task and the FP pair proofs assume them.
  localparam int PLACED_ROWS = 2 * LANES;

  localparam int TREE_DEPTH = tree_depth(PLACED_ROWS);

  logic [ROWS-1:0][COLS-1:0] csa_ok;

  for (genvar row = 0; row < ROWS; row++) begin : g_csa_row
    for (genvar col = 0; col < COLS; col++) begin : g_csa_col
      window_t [TREE_DEPTH:0] level_sum;
      window_t first_in;
      window_t first_out;
      window_t next_in;
      window_t next_out;

      // The tree is read across the hierarchy, so the simulator keeps it whole.
      /* verilator lint_off SPLITVAR */
      always_comb begin
        for (int level = 0; level <= TREE_DEPTH; level++) begin
          level_sum[level] = '0;
          for (int index = 0; index < tree_rows(PLACED_ROWS, level); index++) begin
            level_sum[level] += u_arr.g_row[row].g_col[col].u_pe.tree[level][index];
          end
        end
      end
      /* verilator lint_on SPLITVAR */

      assign first_in = u_arr.g_row[row].g_col[col].u_pe.placed_sum +
          u_arr.g_row[row].g_col[col].u_pe.placed_carry +
          u_arr.g_row[row].g_col[col].u_pe.acc_sum_in;
      assign first_out = u_arr.g_row[row].g_col[col].u_pe.first_sum +
          u_arr.g_row[row].g_col[col].u_pe.first_carry;
      assign next_in = first_out + u_arr.g_row[row].g_col[col].u_pe.acc_carry_in;
      assign next_out = u_arr.g_row[row].g_col[col].u_pe.sum_nxt +
          u_arr.g_row[row].g_col[col].u_pe.carry_nxt;

      always_comb begin
        csa_ok[row][col] = (first_out == first_in) && (next_out == next_in);
        for (int level = 0; level < TREE_DEPTH; level++) begin
          if (level_sum[level+1] != level_sum[level]) begin
            csa_ok[row][col] = 1'b0;
          end
        end
      end
    end
  end

  // DESIGN BEAT
  logic [ROWS/2-1:0] arr_beat1;

  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_beat_pair
    assign arr_beat1[pair] = u_arr.g_pair[pair].beat1_r;
  end

  // ASSERTIONS
`ifdef FORMAL
  // The pairs and the shadow load on the same edge, so the check holds in
  // every step, and induction sees no step without it.
  logic started_r;
  initial started_r = 1'b0;
  always_ff @(posedge clk) started_r <= 1'b1;

  m_reset_first :
  assume property (@(posedge clk) started_r || !i_rst_n);

`ifdef CHECK_CSA
  // The placed rows and the pairs are free here, so the lemma holds for any rows.
  always_comb begin
    f_csa_exact : assert (&csa_ok);
  end

`elsif DRAIN_COL
  // Both cells of one column, its drain registers and its bus. The pair checks of the cell
  // proofs are proved again here, so the drained sums rest only on the lemmas of those proofs.
  logic [ROWS-1:0] column_ok;
  logic [ROWS-1:0] column_fp_ok;
  logic [ROWS-1:0] column_lane_ok;
  logic [ROWS-1:0] column_placed_ok;
  logic [ROWS-1:0] column_csa_ok;

  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      column_ok[row] = cell_ok[row][`DRAIN_COL];
      column_fp_ok[row] = cell_fp_ok[row][`DRAIN_COL];
      column_lane_ok[row] = &lane_ok[row][`DRAIN_COL];
      column_placed_ok[row] = &placed_ok[row][`DRAIN_COL];
      column_csa_ok[row] = csa_ok[row][`DRAIN_COL];
    end
  end

`ifdef CHECK_FP
  always_comb begin
    m_csa_exact : assume (&column_csa_ok);
    if (started_r && step_r) begin
      m_placed_exact : assume (&column_placed_ok);
    end
    if (started_r && known_fp_r) begin
      f_pair_fp_exact : assert (&column_fp_ok);
    end
    if (started_r) begin
      f_drain_fp_exact :
      assert ((!(drain.valid && known_fp_r) || bus_even_fp_exact[`DRAIN_COL]) &&
              (!(beat1_r && odd_known_fp_r) || bus_odd_fp_exact[`DRAIN_COL]));
    end
  end
`else
  always_comb begin
    if (started_r && step_r) begin
      m_lane_exact : assume (&column_lane_ok);
    end
    if (started_r && known_r) begin
      f_pair_exact : assert (&column_ok);
    end
    if (started_r) begin
      f_drain_exact :
      assert ((!(drain.valid && known_r) || bus_even_exact[`DRAIN_COL]) &&
              (!(beat1_r && odd_known_r) || bus_odd_exact[`DRAIN_COL]));
    end
  end
`endif

  // The ops on the free control inputs need not step in order, so two drains could fall in
  // adjacent cycles. The sequencer never does that, and the array asserts it.
  always_comb begin
    m_drain_spacing : assume (!(drain.valid && beat1_r));
    if (started_r) begin
      f_drain_beat1 : assert (arr_beat1 == {PAIRS{beat1_r}});
      f_drain_even : assert (beat1_r || bus_even_ok[`DRAIN_COL]);
      f_drain_odd : assert (!beat1_r || bus_odd_ok[`DRAIN_COL]);
    end
  end

`elsif CELL_ROW
  // One cell per proof task keeps each query to one cell's logic, because the
  // other cells drive nothing that is checked and are removed.
`ifdef CHECK_FP
  always_comb begin
    m_csa_exact : assume (csa_ok[`CELL_ROW][`CELL_COL]);
    if (started_r && step_r) begin
      m_placed_exact : assume (&placed_ok[`CELL_ROW][`CELL_COL]);
    end
    if (started_r && known_fp_r) begin
      f_pair_fp_exact : assert (cell_fp_ok[`CELL_ROW][`CELL_COL]);
    end
  end
`else
  // The lane lemma is proved by the exhaustive sweep of the simulation.
  always_comb begin
    if (started_r && step_r) begin
      m_lane_exact : assume (&lane_ok[`CELL_ROW][`CELL_COL]);
    end
    if (started_r && known_r) begin
      f_pair_exact : assert (cell_ok[`CELL_ROW][`CELL_COL]);
    end
  end
`endif

`elsif CHECK_OPERANDS
  // No lemma is assumed here. The decode itself is covered by the pair proofs.
  always_comb begin
    if (started_r && step_r) begin
      f_operands_step : assert (&operand_ok);
    end
  end

`elsif CHECK_CONTROLS
  always_comb begin
    if (started_r) begin
      f_controls_step : assert ((&control_ok) && op_ok);
    end
    if (started_r && quiet_r) begin
      f_controls_reset : assert ((&control_low) && (arr_ctl == '0));
    end
  end

`elsif CHECK_IDLE
  // The first cycle can run a step that the harness did not see, so the hold is checked
  // from the second edge on.
  logic settled_r;
  logic idle_r;  // the last cycle ran no array step
  pe_out_t [ROWS-1:0][COLS-1:0] pe_last_r;

  initial settled_r = 1'b0;

  always_ff @(posedge clk) begin
    settled_r <= started_r;
    idle_r    <= !step_r;
    pe_last_r <= pe;
  end

  always_comb begin
    if (started_r && !step_r) begin
      f_idle_valid_low : assert ((&valid_low) && !arr_ctl.valid);
    end
    if (settled_r && idle_r) begin
      f_idle_holds : assert (pe == pe_last_r);
    end
  end

`else
  always_comb begin
    if (started_r && step_r) begin
      m_lane_exact : assume (&lane_ok);
    end
    if (started_r && known_r) begin
      f_pair_exact : assert (&cell_ok);
    end
  end
`endif

`ifdef CHECK_DRAIN_COVER
  // The cover points want whole ops, so here the control steps in order as the sequencer
  // drives it, and a reset drops the op in flight.
  always_comb begin
    if (started_r && i_rst_n && step_r && (ctl_r.step != step_t'(STEPS - 1))) begin
      m_op_continues :
      assume (step_in && (i_arr_ctl.step == ctl_r.step + step_t'(1)) &&
              (i_arr_ctl.fmt == ctl_r.fmt) && (i_arr_ctl.chain_start == ctl_r.chain_start));
    end
    if (started_r && step_in && (i_arr_ctl.step != '0)) begin
      m_op_in_order : assume (step_r && (i_arr_ctl.step == ctl_r.step + step_t'(1)));
    end
  end

  c_drain_next_int :
  cover property (@(posedge clk) i_rst_n && o_event[EV_DRAIN_NEXT] && odd_known_r);
  c_drain_next_fp :
  cover property (@(posedge clk) i_rst_n && o_event[EV_DRAIN_NEXT] && odd_known_fp_r);
  c_drain_reuse :
  cover property (@(posedge clk) i_rst_n && o_event[EV_DRAIN_REUSE]);
`endif

`ifdef CHECK_STAGE_COVER
  c_idle_after_last :
  cover property (@(posedge clk) i_rst_n && o_event[EV_IDLE_AFTER_LAST]);
`endif

`ifdef CHECK_COVER
  c_chain_int4 :
  cover property (@(posedge clk) i_rst_n && o_event[EV_CONTINUE] && (ctl_r.fmt == FMT_INT4));
  c_gated :
  cover property (@(posedge clk) i_rst_n && o_event[EV_GATED] && (step_sum != '0));
  c_fp_far :
  cover property (@(posedge clk) i_rst_n && o_event[EV_FP_FAR] && o_event[EV_FP_CHAIN]);
`endif

`else
  // Simulation form: the invariant, and separately the step relation of the pair.
  word_t [ROWS-1:0][COLS-1:0] pair_word;

  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      for (int col = 0; col < COLS; col++) begin
        pair_word[row][col] = word_t'(pe[row][col].sum + pe[row][col].carry);
      end
    end
  end

  s_pair_exact :
  assert property (@(posedge clk) disable iff (!i_rst_n) known_r |-> &cell_ok)
  else $fatal(1, "RESULT: FAIL tb_fv_arr s_pair_exact");

  s_pair_fp_exact :
  assert property (@(posedge clk) disable iff (!i_rst_n) known_fp_r |-> &cell_fp_ok)
  else $fatal(1, "RESULT: FAIL tb_fv_arr s_pair_fp_exact");

  s_lane_exact :
  assert property (@(posedge clk) disable iff (!i_rst_n) step_r |-> &lane_ok)
  else $fatal(1, "RESULT: FAIL tb_fv_arr s_lane_exact");

  s_csa_exact :
  assert property (@(posedge clk) &csa_ok)
  else $fatal(1, "RESULT: FAIL tb_fv_arr s_csa_exact");

  s_placed_exact :
  assert property (@(posedge clk) disable iff (!i_rst_n) step_r |-> &placed_ok)
  else $fatal(1, "RESULT: FAIL tb_fv_arr s_placed_exact");

  s_drain_beat1 :
  assert property (@(posedge clk) disable iff (!i_rst_n) arr_beat1 == {PAIRS{beat1_r}})
  else $fatal(1, "RESULT: FAIL tb_fv_arr s_drain_beat1");

  s_drain_spacing :
  assert property (@(posedge clk) disable iff (!i_rst_n) !(drain.valid && beat1_r))
  else $fatal(1, "RESULT: FAIL tb_fv_arr s_drain_spacing");

  s_drain_even :
  assert property (@(posedge clk) disable iff (!i_rst_n) !beat1_r |-> &bus_even_ok)
  else $fatal(1, "RESULT: FAIL tb_fv_arr s_drain_even");

  s_drain_odd :
  assert property (@(posedge clk) disable iff (!i_rst_n) beat1_r |-> &bus_odd_ok)
  else $fatal(1, "RESULT: FAIL tb_fv_arr s_drain_odd");

  s_drain_exact :
  assert property (@(posedge clk) disable iff (!i_rst_n)
      (!(drain.valid && known_r) || &bus_even_exact) &&
      (!(beat1_r && odd_known_r) || &bus_odd_exact))
  else $fatal(1, "RESULT: FAIL tb_fv_arr s_drain_exact");

  s_drain_fp_exact :
  assert property (@(posedge clk) disable iff (!i_rst_n)
      (!(drain.valid && known_fp_r) || &bus_even_fp_exact) &&
      (!(beat1_r && odd_known_fp_r) || &bus_odd_fp_exact))
  else $fatal(1, "RESULT: FAIL tb_fv_arr s_drain_fp_exact");

  s_operands_step :
  assert property (@(posedge clk) disable iff (!i_rst_n) step_r |-> &operand_ok)
  else $fatal(1, "RESULT: FAIL tb_fv_arr s_operands_step");

  s_controls_step :
  assert property (@(posedge clk) disable iff (!i_rst_n) &control_ok && op_ok)
  else $fatal(1, "RESULT: FAIL tb_fv_arr s_controls_step");

  s_controls_reset :
  assert property (@(posedge clk) disable iff (!i_rst_n) quiet_r |-> &control_low && arr_ctl == '0)
  else $fatal(1, "RESULT: FAIL tb_fv_arr s_controls_reset");

  s_idle_valid_low :
  assert property (@(posedge clk) disable iff (!i_rst_n) !step_r |-> &valid_low && !arr_ctl.valid)
  else $fatal(1, "RESULT: FAIL tb_fv_arr s_idle_valid_low");

  s_idle_holds :
  assert property (@(posedge clk) disable iff (!i_rst_n) !step_r |=> pe == $past(pe))
  else $fatal(1, "RESULT: FAIL tb_fv_arr s_idle_holds");

  // The FP shadow splits each product at four-bit offsets. Here the split is
  // held to the whole product, significands times 2^(ea - 1 + eb - 1).
  logic fp_split_ok;

  always_comb begin
    fp_split_ok = 1'b1;
    for (int row = 0; row < ROWS; row++) begin
      for (int col = 0; col < COLS; col++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          fp_value_t a_fp;
          fp_value_t b_fp;
          window_t   whole;
          a_fp = fp_value(a_raw_r[row][8*lane+:8], ctl_r.fmt);
          b_fp = fp_value(b_raw_r[col][8*lane+:8], ctl_r.fmt);
          whole = (window_t'(a_fp.significand) * window_t'(b_fp.significand)) <<
              (6'(a_fp.exponent) + 6'(b_fp.exponent));
          if ((window_t'(lane_product[row][col][lane]) << {lane_shift[row][col][lane], 2'b00}) !=
              whole) begin
            fp_split_ok = 1'b0;
          end
        end
      end
    end
  end

  s_fp_split :
  assert property (@(posedge clk) disable iff (!i_rst_n) step_r && fp_r |-> fp_split_ok)
  else $fatal(1, "RESULT: FAIL tb_fv_arr s_fp_split");

  s_pair_loads :
  assert property (@(posedge clk) disable iff (!i_rst_n)
      step_r && int_r && load_r |=> pair_word == $past(
      step_sum
  ))
  else $fatal(1, "RESULT: FAIL tb_fv_arr s_pair_loads");

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar col = 0; col < COLS; col++) begin : g_col
      s_pair_adds :
      assert property (@(posedge clk) disable iff (!i_rst_n)
          step_r && int_r && !load_r |=>
          pair_word[row][col] == $past(
          pair_word[row][col]
      ) + $past(
          step_sum[row][col]
      ))
      else $fatal(1, "RESULT: FAIL tb_fv_arr s_pair_adds");

      s_pair_holds :
      assert property (@(posedge clk) disable iff (!i_rst_n) !step_r |=> pe[row][col].sum == $past(
          pe[row][col].sum
      ) && pe[row][col].carry == $past(
          pe[row][col].carry
      ))
      else $fatal(1, "RESULT: FAIL tb_fv_arr s_pair_holds");
    end
  end
`endif

endmodule
