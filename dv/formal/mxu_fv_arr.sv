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
    localparam int EVENTS = 6
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_gate_en,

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
  arr_ctl_t unpk_ctl;
  pe_ctl_t [ROWS-1:0] pe_ctl;
  a_opnd_t [ROWS-1:0] a_opnd;
  b_opnd_t [COLS-1:0] b_opnd;
  pe_out_t [ROWS-1:0][COLS-1:0] pe;

  mxu_unpk #(
      .ROWS (ROWS),
      .COLS (COLS),
      .LANES(LANES)
  ) u_unpk (
      .i_clk    (clk),
      .i_rst_n  (i_rst_n),
      .i_arr_ctl(i_arr_ctl),
      .i_a_slice(i_a_slice),
      .i_b_slice(i_b_slice),
      .o_arr_ctl(unpk_ctl),
      .o_pe_ctl (pe_ctl),
      .o_a_opnd (a_opnd),
      .o_b_opnd (b_opnd)
  );

  mxu_arr #(
      .ROWS (ROWS),
      .COLS (COLS),
      .LANES(LANES)
  ) u_arr (
      .i_clk    (clk),
      .i_rst_n  (i_rst_n),
      .i_gate_en(i_gate_en),
      .i_arr_ctl(unpk_ctl),
      .i_pe_ctl (pe_ctl),
      .i_a_opnd (a_opnd),
      .i_b_opnd (b_opnd),
      .o_pe     (pe)
  );

  // PLAIN PRODUCTS
  function automatic int9_t element(logic [7:0] bits, logic is_signed, logic nibble);
    if (nibble) begin
      return is_signed ? int9_t'($signed(bits[3:0])) : int9_t'({1'b0, bits[3:0]});
    end
    return is_signed ? int9_t'($signed(bits)) : int9_t'({1'b0, bits});
  endfunction

  function automatic word_t lane_product(logic [7:0] a, logic [7:0] b, fmt_e fmt, logic a_signed,
                                         logic b_signed);
    int18_t low;
    int18_t high;
    if (fmt == FMT_INT4) begin
      low  = int18_t'(element(a, a_signed, 1'b1)) * int18_t'(element(b, b_signed, 1'b1));
      high = int18_t'(element(a >> 4, a_signed, 1'b1)) * int18_t'(element(b >> 4, b_signed, 1'b1));
      return word_t'(low) + word_t'(high);
    end
    low = int18_t'(element(a, a_signed, 1'b0)) * int18_t'(element(b, b_signed, 1'b0));
    return word_t'(low);
  endfunction

  // SHADOW SUM
  // The harness keeps its own copy of the raw step beside the unpack registers.
  logic step_in;
  logic step_r;
  logic load_r;
  logic int_r;
  // The tile fields of the copy are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  arr_ctl_t ctl_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ROWS-1:0][SLICE_BITS-1:0] a_raw_r;
  logic [ROWS-1:0][SLICE_BITS-1:0] b_raw_r;
  logic known_r;  // the pairs hold an INT chain that started in view
  word_t [ROWS-1:0][COLS-1:0] shadow_r;
  word_t [ROWS-1:0][COLS-1:0] step_sum;

  assign step_in = i_arr_ctl.valid && !i_arr_ctl.store;
  assign load_r  = step_r && ctl_r.chain_start && (ctl_r.step == '0);
  assign int_r   = (ctl_r.fmt == FMT_INT8) || (ctl_r.fmt == FMT_INT4);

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

  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      for (int col = 0; col < COLS; col++) begin
        step_sum[row][col] = '0;
        for (int lane = 0; lane < LANES; lane++) begin
          step_sum[row][col] += lane_product(
              a_raw_r[row][8*lane+:8],
              b_raw_r[col][8*lane+:8],
              ctl_r.fmt,
              ctl_r.a_signed,
              ctl_r.b_signed
          );
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      known_r <= 1'b0;
    end else if (step_r) begin
      known_r <= int_r && (load_r || known_r);
    end
  end

  always_ff @(posedge clk) begin
    if (step_r) begin
      for (int row = 0; row < ROWS; row++) begin
        for (int col = 0; col < COLS; col++) begin
          shadow_r[row][col] <= (load_r ? '0 : shadow_r[row][col]) + step_sum[row][col];
        end
      end
    end
  end

  // CHECK TERM
  logic [ROWS-1:0][COLS-1:0] cell_ok;

  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      for (int col = 0; col < COLS; col++) begin
        cell_ok[row][col] = word_t'(pe[row][col].sum + pe[row][col].carry) == shadow_r[row][col];
      end
    end
  end

  // EVENTS
  always_comb begin
    o_event                = '0;
    o_event[EV_INT8]       = step_r && known_r && (ctl_r.fmt == FMT_INT8);
    o_event[EV_INT4]       = step_r && known_r && (ctl_r.fmt == FMT_INT4);
    o_event[EV_CONTINUE]   = step_r && int_r && !ctl_r.chain_start && (ctl_r.step == '0) && known_r;
    o_event[EV_GATED]      = step_r && i_gate_en && int_r && known_r;
    o_event[EV_FP]         = step_r && !int_r;
    o_event[EV_MIXED_SIGN] = step_r && int_r && (ctl_r.a_signed != ctl_r.b_signed) && known_r;
  end

  // LANE LEMMA
  // Each lane pair of a step sums exactly to the plain lane product plus the
  // lane bias. The pair proof assumes it, so that no single query holds both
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
        assign plain_value = LEMMA_W'(lane_product(
            a_raw_r[row][8*lane+:8],
            b_raw_r[col][8*lane+:8],
            ctl_r.fmt,
            ctl_r.a_signed,
            ctl_r.b_signed
        )) + LEMMA_W'(LANE_BIAS);
        assign lane_ok[row][col][lane] = pair_value == plain_value;
      end
    end
  end

  // ASSERTIONS
`ifdef FORMAL
  // The pairs and the shadow load on the same edge, so the check holds in
  // every step, and induction sees no step without it.
  logic started_r;
  initial started_r = 1'b0;
  always_ff @(posedge clk) started_r <= 1'b1;

  // One cell per proof task keeps each query to one cell's logic, because the
  // other cells drive nothing that is checked and are removed.
  logic lane_check;
  logic pair_check;

`ifdef CELL_ROW
  assign lane_check = &lane_ok[`CELL_ROW][`CELL_COL];
  assign pair_check = cell_ok[`CELL_ROW][`CELL_COL];
`else
  assign lane_check = &lane_ok;
  assign pair_check = &cell_ok;
`endif

  // The lane lemma is proved by the exhaustive sweep of the simulation.
  always_comb begin
    if (started_r && step_r && int_r) begin
      m_lane_exact : assume (lane_check);
    end
  end

  m_reset_first :
  assume property (@(posedge clk) started_r || !i_rst_n);

  always_comb begin
    if (started_r && known_r) begin
      f_pair_exact : assert (pair_check);
    end
  end

`ifdef CHECK_COVER
  c_chain_int4 :
  cover property (@(posedge clk) i_rst_n && o_event[EV_CONTINUE] && (ctl_r.fmt == FMT_INT4));
  c_gated :
  cover property (@(posedge clk) i_rst_n && o_event[EV_GATED] && (step_sum != '0));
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

  s_lane_exact :
  assert property (@(posedge clk) disable iff (!i_rst_n) step_r && int_r |-> &lane_ok)
  else $fatal(1, "RESULT: FAIL tb_fv_arr s_lane_exact");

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
