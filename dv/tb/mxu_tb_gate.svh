class mxu_tb_gate_monitor;
  typedef logic [ROWS-1:0][COLS-1:0] cell_map_t;

  typedef enum {
    STEP_ADDS,    // a product with two nonzero operands
    STEP_EMPTY,   // every product has a zero operand
    STEP_NO_RULE  // a NaN or infinity against a nonzero operand, or an unknown byte
  } step_kind_e;

  // One array step as the issue report and the slot table place it
  typedef struct {
    cell_map_t want_closed;
    cell_map_t no_rule;
    int        number;       // program number of the MMA
    int        step;
    bit        gate;
    bit        load;
  } step_plan_t;

  mxu_ref_model model;
  mxu_tb_scoreboard sb;
  bit enabled;  // a test turns the check on

  step_plan_t plan_at[int];  // by cycle

  // chain state of the last MMA
  int last_issue = -1000;
  fmt_e last_fmt;
  int last_c;

  // COUNTS SINCE THE LAST CLEAR
  int closed[ROWS][COLS];  // gate closed in a step
  int expected[ROWS][COLS];
  int cell_steps;
  int closed_total;
  int expected_total;
  int no_rule_steps;
  int no_rule_closed;
  int wrongly_closed;
  int wrongly_open;

  function new(mxu_ref_model model, mxu_tb_scoreboard sb);
    this.model = model;
    this.sb    = sb;
    clear();
  endfunction

  function void clear();
    foreach (closed[r, c]) begin
      closed[r][c]   = 0;
      expected[r][c] = 0;
    end
    cell_steps     = 0;
    closed_total   = 0;
    expected_total = 0;
    no_rule_steps  = 0;
    no_rule_closed = 0;
    wrongly_closed = 0;
    wrongly_open   = 0;
  endfunction

  // A reset ends every chain and every op in flight.
  function void reset();
    plan_at.delete();
    last_issue = -1000;
  endfunction

  // OPERAND RULE
  // A product adds nothing when one of its operands is zero, because a zero Booth digit isolates
  // its partial-product row. The specification does not say what a NaN or infinity enters the
  // array as, so a step whose only products that are not plainly zero have such an operand is
  // counted and left unchecked. E4M3 has only S.1111.111 as a special value, and E5M2 has
  // S.11111.xx.
  static function bit fp_special(logic [7:0] x, fmt_e fmt);
    if (fmt == FMT_E5M2) return x[6:2] == 5'h1F;
    return x[6:0] == 7'h7F;
  endfunction

  static function step_kind_e cell_step(row_data_t a, row_data_t a_known, row_data_t b,
                                        row_data_t b_known, int step, fmt_e fmt);
    bit no_rule = 1'b0;
    for (int k = 0; k < LANES; k++) begin
      int lsb = 8 * (LANES * step + k);
      logic [7:0] x = a[lsb+:8];
      logic [7:0] y = b[lsb+:8];
      if (!(&a_known[lsb+:8] && &b_known[lsb+:8])) begin
        no_rule = 1'b1;
        continue;
      end
      case (fmt)
        FMT_INT8: if (x != 8'd0 && y != 8'd0) return STEP_ADDS;
        FMT_INT4: begin
          if ((x[3:0] != 4'd0 && y[3:0] != 4'd0) || (x[7:4] != 4'd0 && y[7:4] != 4'd0)) begin
            return STEP_ADDS;
          end
        end
        default: begin
          // +0 and -0 are zero in both formats.
          if (x[6:0] != 7'd0 && y[6:0] != 7'd0) begin
            if (fp_special(x, fmt) || fp_special(y, fmt)) no_rule = 1'b1;
            else return STEP_ADDS;
          end
        end
      endcase
    end
    return no_rule ? STEP_NO_RULE : STEP_EMPTY;
  endfunction

  // ISSUE
  // Step s of an MMA issued in t runs in t+2+s, and the accumulator loads at the end of it.
  function void issued(mxu_tb_op op, int cycle);
    uop_t u = op.u;
    bit   int_fmt;
    bit   chained;
    row_data_t a[ROWS];
    row_data_t a_known[ROWS];
    row_data_t b[COLS];
    row_data_t b_known[COLS];
    if (u.op != OP_MMA) return;

    int_fmt = u.fmt inside {FMT_INT8, FMT_INT4};
    chained = int_fmt && cycle - last_issue == STEPS && u.fmt == last_fmt &&
        int'(u.c_tile) == last_c;
    last_issue = cycle;
    last_fmt = u.fmt;
    last_c = int'(u.c_tile);
    if (!enabled) return;

    foreach (a[r]) a[r] = model.get_row_mask(int'(u.a_tile), r, a_known[r]);
    foreach (b[c]) b[c] = model.get_row_mask(int'(u.b_tile), c, b_known[c]);
    for (int s = 0; s < STEPS; s++) begin
      step_plan_t plan;
      plan.want_closed = '0;
      plan.no_rule     = '0;
      plan.number      = op.number;
      plan.step        = s;
      plan.gate        = model.gate_en;
      plan.load        = (s == 0) && !chained;
      if (plan.gate && !plan.load) begin
        for (int r = 0; r < ROWS; r++) begin
          for (int c = 0; c < COLS; c++) begin
            step_kind_e kind = cell_step(a[r], a_known[r], b[c], b_known[c], s, u.fmt);
            plan.want_closed[r][c] = (kind == STEP_EMPTY);
            plan.no_rule[r][c]     = (kind == STEP_NO_RULE);
          end
        end
      end
      plan_at[cycle+2+s] = plan;
    end
  endfunction

  // PROBE
  function void sample_gates(int cycle, cell_map_t open);
    step_plan_t plan;
    if (!plan_at.exists(cycle)) return;
    plan = plan_at[cycle];
    plan_at.delete(cycle);

    for (int r = 0; r < ROWS; r++) begin
      for (int c = 0; c < COLS; c++) begin
        bit shut = !open[r][c];
        if (plan.no_rule[r][c]) begin
          no_rule_steps++;
          if (shut) no_rule_closed++;
          continue;
        end
        cell_steps++;
        if (shut) begin
          closed[r][c]++;
          closed_total++;
        end
        if (plan.want_closed[r][c]) begin
          expected[r][c]++;
          expected_total++;
        end
        if (shut && !plan.want_closed[r][c]) begin
          wrongly_closed++;
          if (wrongly_closed == 1) mismatch(plan, r, c, "closed", "open");
        end else if (!shut && plan.want_closed[r][c]) begin
          wrongly_open++;
          if (wrongly_open == 1) mismatch(plan, r, c, "open", "closed");
        end
      end
    end
  endfunction

  function void mismatch(step_plan_t plan, int r, int c, string seen, string want);
    string detail = "gating off";
    if (plan.gate) detail = "gating on";
    if (plan.load) detail = {detail, ", step 0 of a chain"};
    sb.error($sformatf(
             "op %0d step %0d, cell (%0d, %0d): clock gate %s, expected %s (%s)",
             plan.number,
             plan.step,
             r,
             c,
             seen,
             want,
             detail
             ));
  endfunction

  // SUMMARY
  // Compares the closed cycles of every cell with the rule and prints the counts.
  function void check(string label, int cycle);
    int cells_differ = 0;
    foreach (plan_at[at]) begin
      if (at < cycle) sb.error($sformatf("%s: the gate probe missed cycle %0d", label, at));
    end
    foreach (closed[r, c]) begin
      if (closed[r][c] != expected[r][c]) begin
        cells_differ++;
        if (cells_differ == 1) begin
          sb.error($sformatf(
                   "%s: cell (%0d, %0d) gated in %0d steps, expected %0d",
                   label,
                   r,
                   c,
                   closed[r][c],
                   expected[r][c]
                   ));
        end
      end
    end
    $display("gate probe %s: %0d cell steps, %0d gated against %0d expected, %0d cells differ",
             label, cell_steps, closed_total, expected_total, cells_differ);
    $display(
        "gate probe %s: %0d closed and %0d open against the rule, %0d left to no rule (%0d gated)",
        label, wrongly_closed, wrongly_open, no_rule_steps, no_rule_closed);
    if (cell_steps == 0) sb.error($sformatf("%s: the gate probe saw no array step", label));
  endfunction
endclass
