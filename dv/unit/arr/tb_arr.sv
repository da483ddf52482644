module tb_arr #(
    parameter int ROWS = mxu_pkg::ROWS,
    parameter int COLS = mxu_pkg::COLS
);
  import mxu_pkg::*;
  import mxu_dp_pkg::*;
  import mxu_dp_model_pkg::*;

  localparam int K_BYTES = STEPS * LANES;
  localparam int SLICE_BITS = LANES * 8;
  localparam int N_RANDOM_OPS = 240;
  localparam int DRAIN_CYCLES = 24;
  localparam int ZERO_STEP = 5;  // K-slice with all-zero B digits
  localparam int SCAN_CYCLES = 10;
  localparam int PAIRS = ROWS / 2;
  localparam int FORMATS = 4;

  typedef enum int {
    DATA_RANDOM,
    DATA_SPARSE,
    DATA_EXTREME,
    DATA_MIN,
    DATA_ZERO,
    DATA_ZERO_FIRST,
    DATA_ZERO_STEP,
    DATA_NEG_ZERO,
    DATA_FP_FINITE,
    DATA_FP_SPECIAL,
    DATA_PAIR_SPLIT
  } data_e;

  // One cycle of the tile file output
  typedef struct packed {
    arr_ctl_t ctl;
    logic [ROWS-1:0][SLICE_BITS-1:0] a_slice;
    logic [ROWS-1:0][SLICE_BITS-1:0] b_slice;
  } beat_t;

  class arr_check;
    int cycle;
    int op;
    fmt_e fmt;
    bit drain;  // no chained op follows, so the op drains in its t+18
    win_t acc[ROWS][COLS];
    fp_side_t side[ROWS][COLS];
  endclass

  logic clk;
  logic rst_n;
  int cycle;

  beat_t beat;
  drain_t drain;
  pe_ctl_t pe_ctl;
  a_opnd_t [ROWS-1:0] a_opnd;
  b_opnd_t [COLS-1:0] b_opnd;
  arr_ctl_t op_gated;
  arr_ctl_t op_free;
  pe_out_t [ROWS/2-1:0][COLS-1:0] bus_gated;
  pe_out_t [ROWS/2-1:0][COLS-1:0] bus_free;
  logic gate_en;  // CFG of the gated array, switched at random and also inside an op
  logic scan_en;  // scan shift of both arrays

  // DESIGN
  mxu_unpk #(
      .ROWS (ROWS),
      .COLS (COLS),
      .LANES(LANES)
  ) u_unpk (
      .i_arr_ctl(beat.ctl),
      .i_a_slice(beat.a_slice),
      .i_b_slice(beat.b_slice),
      .o_pe_ctl (pe_ctl),
      .o_a_opnd (a_opnd),
      .o_b_opnd (b_opnd)
  );

  mxu_arr #(
      .ROWS (ROWS),
      .COLS (COLS),
      .LANES(LANES)
  ) u_arr_gated (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_gate_en  (gate_en),
      .i_scan_en  (scan_en),
      .i_drain    (drain),
      .i_arr_ctl  (beat.ctl),
      .i_pe_ctl   (pe_ctl),
      .i_a_opnd   (a_opnd),
      .i_b_opnd   (b_opnd),
      .o_arr_ctl  (op_gated),
      .o_drain_bus(bus_gated)
  );

  mxu_arr #(
      .ROWS (ROWS),
      .COLS (COLS),
      .LANES(LANES)
  ) u_arr_free (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_gate_en  (1'b0),
      .i_scan_en  (scan_en),
      .i_drain    (drain),
      .i_arr_ctl  (beat.ctl),
      .i_pe_ctl   (pe_ctl),
      .i_a_opnd   (a_opnd),
      .i_b_opnd   (b_opnd),
      .o_arr_ctl  (op_free),
      .o_drain_bus(bus_free)
  );

  // Unpacked copies keep the checker loops cheap to simulate. The cells are read in place,
  // because only the drain buses leave the array and a chained op never drains.
  pe_out_t gated_cell[ROWS][COLS];
  pe_out_t free_cell [ROWS][COLS];
  pe_ctl_t gated_step[ROWS][COLS];  // step controls at the cell ports
  pe_ctl_t free_step [ROWS][COLS];
  logic gated_gate[ROWS][COLS];  // gating enable at the cell ports
  logic free_gate [ROWS][COLS];
  logic gated_clock[ROWS][COLS];  // accumulator clock enables
  logic free_clock [ROWS][COLS];
  win_t gated_sum_next[ROWS][COLS];  // accumulator D inputs
  win_t free_sum_next [ROWS][COLS];
  win_t gated_carry_next[ROWS][COLS];
  win_t free_carry_next [ROWS][COLS];

  for (genvar row = 0; row < ROWS; row++) begin : g_copy_row
    for (genvar col = 0; col < COLS; col++) begin : g_copy_col
      assign gated_cell[row][col] = u_arr_gated.g_row[row].g_col[col].u_pe.o_pe;
      assign free_cell[row][col]  = u_arr_free.g_row[row].g_col[col].u_pe.o_pe;
      assign gated_step[row][col] = {
        u_arr_gated.g_row[row].g_col[col].u_pe.i_valid,
        u_arr_gated.g_row[row].g_col[col].u_pe.i_load,
        u_arr_gated.g_row[row].g_col[col].u_pe.i_fp
      };
      assign free_step[row][col] = {
        u_arr_free.g_row[row].g_col[col].u_pe.i_valid,
        u_arr_free.g_row[row].g_col[col].u_pe.i_load,
        u_arr_free.g_row[row].g_col[col].u_pe.i_fp
      };
      assign gated_gate[row][col] = u_arr_gated.g_row[row].g_col[col].u_pe.i_gate_en;
      assign free_gate[row][col] = u_arr_free.g_row[row].g_col[col].u_pe.i_gate_en;
      assign gated_clock[row][col] = u_arr_gated.g_row[row].g_col[col].u_pe.acc_en;
      assign free_clock[row][col] = u_arr_free.g_row[row].g_col[col].u_pe.acc_en;
      assign gated_sum_next[row][col] = u_arr_gated.g_row[row].g_col[col].u_pe.sum_nxt;
      assign free_sum_next[row][col] = u_arr_free.g_row[row].g_col[col].u_pe.sum_nxt;
      assign gated_carry_next[row][col] = u_arr_gated.g_row[row].g_col[col].u_pe.carry_nxt;
      assign free_carry_next[row][col] = u_arr_free.g_row[row].g_col[col].u_pe.carry_nxt;
    end
  end

  a_opnd_t gated_a[ROWS];  // operand registers
  a_opnd_t free_a [ROWS];
  b_opnd_t gated_b[COLS];
  b_opnd_t free_b [COLS];

  for (genvar row = 0; row < ROWS; row++) begin : g_copy_a
    assign gated_a[row] = u_arr_gated.g_a_reg[row].opnd_r;
    assign free_a[row]  = u_arr_free.g_a_reg[row].opnd_r;
  end

  for (genvar col = 0; col < COLS; col++) begin : g_copy_b
    assign gated_b[col] = u_arr_gated.g_b_reg[col].opnd_r;
    assign free_b[col]  = u_arr_free.g_b_reg[col].opnd_r;
  end

  pe_out_t gated_bus[PAIRS][COLS];
  pe_out_t free_bus [PAIRS][COLS];
  pe_out_t gated_odd[PAIRS][COLS];  // drain registers
  pe_out_t free_odd [PAIRS][COLS];

  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_copy_pair
    for (genvar col = 0; col < COLS; col++) begin : g_copy_col
      assign gated_bus[pair][col] = bus_gated[pair][col];
      assign free_bus[pair][col]  = bus_free[pair][col];
      assign gated_odd[pair][col] = u_arr_gated.g_pair[pair].g_col[col].odd_r;
      assign free_odd[pair][col]  = u_arr_free.g_pair[pair].g_col[col].odd_r;
    end
  end

  // GATED CLOCK EDGES
  // Rising edges of every register clock, gated array at index 0 and free array at 1
  int a_edges  [2][ ROWS];
  int b_edges  [2][ COLS];
  int odd_edges[2][PAIRS] [COLS];
  int acc_edges[2][ ROWS] [COLS];

  for (genvar row = 0; row < ROWS; row++) begin : g_count_a
    int gated_edges;
    int free_edges;
    always @(posedge u_arr_gated.g_a_reg[row].opnd_clk) gated_edges++;
    always @(posedge u_arr_free.g_a_reg[row].opnd_clk) free_edges++;
    assign a_edges[0][row] = gated_edges;
    assign a_edges[1][row] = free_edges;
  end

  for (genvar col = 0; col < COLS; col++) begin : g_count_b
    int gated_edges;
    int free_edges;
    always @(posedge u_arr_gated.g_b_reg[col].opnd_clk) gated_edges++;
    always @(posedge u_arr_free.g_b_reg[col].opnd_clk) free_edges++;
    assign b_edges[0][col] = gated_edges;
    assign b_edges[1][col] = free_edges;
  end

  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_count_pair
    for (genvar col = 0; col < COLS; col++) begin : g_count_col
      int gated_edges;
      int free_edges;
      always @(posedge u_arr_gated.g_pair[pair].g_col[col].drain_clk) gated_edges++;
      always @(posedge u_arr_free.g_pair[pair].g_col[col].drain_clk) free_edges++;
      assign odd_edges[0][pair][col] = gated_edges;
      assign odd_edges[1][pair][col] = free_edges;
    end
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_count_row
    for (genvar col = 0; col < COLS; col++) begin : g_count_col
      int gated_edges;
      int free_edges;
      always @(posedge u_arr_gated.g_row[row].g_col[col].u_pe.acc_clk) gated_edges++;
      always @(posedge u_arr_free.g_row[row].g_col[col].u_pe.acc_clk) free_edges++;
      assign acc_edges[0][row][col] = gated_edges;
      assign acc_edges[1][row][col] = free_edges;
    end
  end

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 20000) begin
      $display("RESULT: FAIL tb_arr watchdog at cycle %0d", cycle);
      $fatal(1, "tb_arr failed");
    end
  end

  function automatic void fail(string reason);
    $display("RESULT: FAIL tb_arr %s at cycle %0d", reason, cycle);
    $fatal(1, "tb_arr failed");
  endfunction

  // An INT result is its low word, and an FP result the whole window.
  function automatic bit same_result(fmt_e fmt, win_t x, win_t y);
    if (fmt inside {FMT_INT8, FMT_INT4}) return x[WORD_W-1:0] === y[WORD_W-1:0];
    return x === y;
  endfunction

  // STIMULUS
  // Kept in a class, whose methods are compiled once rather than expanded at every call.
  class arr_stimulus;
    beat_t script[$];
    bit in_reset[$];  // reset driven with the beat of the same index
    bit in_scan[$];  // scan enable driven with the beat of the same index
    arr_check checks[$];
    win_t acc_model[ROWS][COLS];
    fp_side_t side_model[ROWS][COLS];
    bit prev_int;
    fmt_e prev_fmt;
    int op_count;
    int chained_ops;
    int store_slots;
    int zero_first_ops;
    int zero_b_ops;  // zero first K-slice or all zero on the B side
    int zero_step_ops;
    int reset_cycles;
    int scan_cycles;
    int start_cycle;

    function new(int first_cycle);
      start_cycle = first_cycle;
    endfunction

    function automatic logic [7:0] pick_byte(data_e mode, fmt_e fmt);
      logic [7:0] extremes[12] = '{
          8'h00,
          8'h01,
          8'h7F,
          8'h80,
          8'h81,
          8'hFF,
          8'h08,
          8'h88,
          8'hF7,
          8'h0F,
          8'hF0,
          8'h77
      };
      logic [7:0] x;
      case (mode)
        DATA_SPARSE: x = ($urandom_range(0, 9) == 0) ? 8'($urandom) : 8'h00;
        DATA_EXTREME: x = extremes[$urandom_range(0, 11)];
        DATA_MIN: x = 8'h80;
        DATA_ZERO: x = 8'h00;
        DATA_FP_FINITE: begin
          do begin x = 8'($urandom);
              end while (dp_model::fp8_decode(x, fmt).nan || dp_model::fp8_decode(x, fmt).infinity);
        end
        DATA_FP_SPECIAL: begin
          case ($urandom_range(
              0, 7
          ))
            0: x = (fmt == FMT_E5M2) ? 8'h7C : 8'h7E;  // +inf or +max
            1: x = (fmt == FMT_E5M2) ? 8'hFC : 8'hFE;
            2: x = 8'h80;  // -0
            3: x = 8'h00;
            4: x = (fmt == FMT_E5M2) ? 8'h7D : 8'h7F;  // NaN
            default: x = 8'($urandom);
          endcase
        end
        default: x = 8'($urandom);
      endcase
      return x;
    endfunction

    function automatic logic [7:0] positive_byte(fmt_e fmt);
      fp8_t v;
      logic [7:0] x;
      do begin
        x = {1'b0, 7'($urandom)};
        v = dp_model::fp8_decode(x, fmt);
      end while (v.nan || v.infinity || v.zero);
      return x;
    endfunction

    // A side of the zero step: infinities and NaNs in every row, lane 0 infinite in E5M2.
    function automatic logic [7:0] special_byte(fmt_e fmt, int lane);
      logic sign;
      sign = 1'($urandom);
      if (fmt == FMT_E5M2 && (lane == 0 || (lane > 1 && $urandom_range(0, 1) == 0))) begin
        return {sign, 7'h7C};
      end
      return (fmt == FMT_E5M2) ? {sign, 7'h7C | 7'($urandom_range(1, 3))} : {sign, 7'h7F};
    endfunction

    // Operand rows of one tile, A side or B side, with the directed slices in place.
    function automatic row_data_t make_tile_row(data_e mode, fmt_e fmt, bit b_side, int index);
      row_data_t row;
      case (mode)
        DATA_ZERO_FIRST: begin
          row = make_row(DATA_RANDOM, fmt);
          row[SLICE_BITS-1:0] = '0;
        end
        DATA_ZERO_STEP: begin
          row = make_row(DATA_FP_FINITE, fmt);
          for (int lane = 0; lane < LANES; lane++) begin
            row[SLICE_BITS*ZERO_STEP+8*lane+:8] = b_side ? {1'($urandom), 7'h00} :
                special_byte(fmt, lane);
          end
        end
        DATA_PAIR_SPLIT: begin
          // Element 0 of an A row depends on the row's place in its pair, and every column
          // has a nonzero element 0. add_op copies the rest of each even row to the odd one.
          if (fmt inside {FMT_E4M3, FMT_E5M2}) begin
            row = make_row(DATA_FP_FINITE, fmt);
            if (b_side) row[7:0] = positive_byte(fmt);
            else row[7:0] = (index % 2 == 0) ? 8'h38 : 8'h40;
          end else begin
            row = make_row(DATA_RANDOM, fmt);
            if (b_side) row[7:0] = {4'($urandom), 4'($urandom_range(1, 15))};
            else row[7:0] = (index % 2 == 0) ? 8'h01 : 8'h02;
          end
        end
        DATA_NEG_ZERO: begin
          // Every product is -0 apart from one +0 in the zero step, lane index % LANES of B.
          for (int k = 0; k < ROW_BYTES; k++) begin
            row[8*k+:8] = b_side ? positive_byte(fmt) : 8'h80;
          end
          for (int lane = 0; lane < LANES; lane++) begin
            row[SLICE_BITS*ZERO_STEP+8*lane+:8] = !b_side ?
                positive_byte(fmt) : (lane == index % LANES) ? 8'h00 : 8'h80;
          end
        end
        default: row = make_row(mode, fmt);
      endcase
      return row;
    endfunction

    function automatic row_data_t make_row(data_e mode, fmt_e fmt);
      row_data_t row;
      for (int k = 0; k < ROW_BYTES; k++) begin
        row[8*k+:8] = pick_byte(mode, fmt);
      end
      return row;
    endfunction

    // Append one op: the tile file beats, the model update and the check at t+18.
    task automatic add_op(fmt_e fmt, bit a_signed, bit b_signed, bit chain_start, data_e a_mode,
                          data_e b_mode);
      row_data_t a_tile[ROWS];
      row_data_t b_tile[COLS];
      arr_check  check;
      arr_ctl_t  ctl;

      for (int row = 0; row < ROWS; row++) begin
        a_tile[row] = make_tile_row(a_mode, fmt, 1'b0, row);
        if (a_mode == DATA_PAIR_SPLIT && row % 2 == 1) begin
          a_tile[row][ROW_W-1:8] = a_tile[row-1][ROW_W-1:8];
        end
      end
      for (int col = 0; col < COLS; col++) begin
        b_tile[col] = make_tile_row(b_mode, fmt, 1'b1, col);
      end

      ctl = '0;
      ctl.valid = 1'b1;
      ctl.a_tile = in_tile_t'($urandom);
      ctl.b_tile = in_tile_t'($urandom);
      ctl.fmt = fmt;
      ctl.a_signed = a_signed;
      ctl.b_signed = b_signed;
      ctl.chain_start = chain_start;
      for (int step = 0; step < STEPS; step++) begin
        beat_t next;
        next.ctl = ctl;
        next.ctl.step = step_t'(step);
        for (int row = 0; row < ROWS; row++) begin
          next.a_slice[row] = a_tile[row][SLICE_BITS*step+:SLICE_BITS];
          next.b_slice[row] = b_tile[row][SLICE_BITS*step+:SLICE_BITS];
        end
        push(next, 1'b0);
      end

      // A chained op takes over the pair in the drain cycle of the op ahead of it.
      if (!chain_start && checks.size() > 0) begin
        checks[$].drain = 1'b0;
      end
      check = new();
      check.cycle = start_cycle + script.size() - STEPS + 17;
      check.op = op_count;
      check.fmt = fmt;
      check.drain = 1'b1;
      for (int row = 0; row < ROWS; row++) begin
        for (int col = 0; col < COLS; col++) begin
          if (chain_start) acc_model[row][col] = '0;
          acc_model[row][col] += dp_model::dot(
              a_tile[row], b_tile[col], K_BYTES, fmt, a_signed, b_signed
          );
          if (fmt == FMT_E4M3 || fmt == FMT_E5M2) begin
            side_model[row][col] = dp_model::side(a_tile[row], b_tile[col], K_BYTES, fmt);
          end

          // The sticky bits must come from the zero step alone, or the case proves nothing.
          if (a_mode == DATA_ZERO_STEP &&
              (!side_model[row][col].nan_in ||
               (fmt == FMT_E5M2 && !side_model[row][col].invalid) ||
               dp_model::side(
                  a_tile[row], b_tile[col], LANES * ZERO_STEP, fmt
              ).nan_in)) begin
            $display("RESULT: FAIL tb_arr zero step stimulus is not isolated");
            $fatal(1, "tb_arr failed");
          end
          if (a_mode == DATA_NEG_ZERO &&
              (side_model[row][col].all_neg_zero || acc_model[row][col] != '0 ||
               !dp_model::side(
                  a_tile[row], b_tile[col], LANES * ZERO_STEP, fmt
              ).all_neg_zero)) begin
            $display("RESULT: FAIL tb_arr negative zero stimulus clears early");
            $fatal(1, "tb_arr failed");
          end
          check.acc[row][col]  = acc_model[row][col];
          check.side[row][col] = side_model[row][col];
        end
      end
      if (a_mode == DATA_PAIR_SPLIT) begin
        for (int pair = 0; pair < PAIRS; pair++) begin
          for (int col = 0; col < COLS; col++) begin
            if (same_result(fmt, check.acc[2*pair][col], check.acc[2*pair+1][col])) begin
              $display("RESULT: FAIL tb_arr pair split stimulus leaves the rows equal");
              $fatal(1, "tb_arr failed");
            end
          end
        end
      end
      checks.push_back(check);

      if (!chain_start) chained_ops++;
      if (a_mode == DATA_ZERO_FIRST) zero_first_ops++;
      if (b_mode inside {DATA_ZERO_FIRST, DATA_ZERO}) zero_b_ops++;
      if (a_mode inside {DATA_ZERO_STEP, DATA_NEG_ZERO}) zero_step_ops++;
      prev_int = fmt inside {FMT_INT8, FMT_INT4};
      prev_fmt = fmt;
      op_count++;
    endtask

    function automatic void push(beat_t next, bit reset_on, bit scan_on = 1'b0);
      script.push_back(next);
      in_reset.push_back(reset_on);
      in_scan.push_back(scan_on);
    endfunction

    // Random bits for every field of a beat, 33 words for the full-size one
    function automatic beat_t random_beat();
      return beat_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                      $urandom, $urandom, $urandom, $urandom, $urandom});
    endfunction

    task automatic add_idle(int cycles);
      beat_t idle;
      for (int i = 0; i < cycles; i++) begin
        idle = random_beat();
        idle.ctl = '0;
        push(idle, 1'b0);
      end
      prev_int = 1'b0;
    endtask

    // Scan shift of an idle array. Slices and op fields are random and valid is low, so the
    // D input of every register changes from cycle to cycle.
    task automatic add_scan(int cycles);
      beat_t shift;
      for (int i = 0; i < cycles; i++) begin
        shift = random_beat();
        shift.ctl.valid = 1'b0;
        push(shift, 1'b0, 1'b1);
      end
      scan_cycles += cycles;
      prev_int = 1'b0;
    endtask

    // A STORE of an input tile takes the A port for a whole slot.
    task automatic add_store();
      beat_t store;
      for (int step = 0; step < STEPS; step++) begin
        store = random_beat();
        store.ctl.valid = 1'b1;
        store.ctl.store = 1'b1;
        store.ctl.step = step_t'(step);
        store.ctl.chain_start = 1'b1;
        push(store, 1'b0);
      end
      store_slots++;
      prev_int = 1'b0;
    endtask

    // Reset of an idle array while the tile file presents array steps. The first step sets
    // valid, load and fp, so a step control that missed the reset would show.
    task automatic add_reset(int cycles);
      beat_t step;
      for (int i = 0; i < cycles; i++) begin
        step = random_beat();
        step.ctl.valid = 1'b1;
        step.ctl.store = 1'b0;
        step.ctl.step = step_t'(i);
        step.ctl.fmt = (i == 0) ? FMT_E4M3 : random_fmt();
        step.ctl.chain_start = 1'b1;
        push(step, 1'b1);
      end
      reset_cycles += cycles;
      prev_int = 1'b0;
    endtask

    function automatic fmt_e random_fmt();
      return fmt_e'($urandom_range(0, 3));
    endfunction

    task automatic build_script();
      // directed: Booth's most negative digit across all K, chained
      add_op(FMT_INT8, 1'b1, 1'b1, 1'b1, DATA_MIN, DATA_MIN);
      add_op(FMT_INT8, 1'b1, 1'b1, 1'b0, DATA_MIN, DATA_MIN);
      add_op(FMT_INT8, 1'b1, 1'b1, 1'b0, DATA_MIN, DATA_MIN);

      // directed: mixed-sign INT4 at the extremes, then a chain with a sign change
      add_op(FMT_INT4, 1'b1, 1'b0, 1'b1, DATA_EXTREME, DATA_EXTREME);
      add_op(FMT_INT4, 1'b0, 1'b1, 1'b0, DATA_EXTREME, DATA_EXTREME);
      add_op(FMT_INT4, 1'b1, 1'b1, 1'b0, DATA_MIN, DATA_MIN);
      add_op(FMT_INT4, 1'b0, 1'b0, 1'b0, DATA_EXTREME, DATA_EXTREME);
      add_idle(3);

      // directed: a zero first K-slice straight after a nonzero op, every format
      for (int f = 0; f < 4; f++) begin
        fmt_e fmt;
        fmt = fmt_e'(f);
        add_op(fmt, 1'b1, 1'b0, 1'b1, DATA_RANDOM, DATA_RANDOM);
        add_op(fmt, 1'b0, 1'b1, 1'b1, DATA_ZERO_FIRST, DATA_RANDOM);
        add_op(fmt, 1'b1, 1'b1, 1'b1, DATA_ZERO, DATA_RANDOM);
      end

      // directed: FP specials and zeros in a step whose B digits are all zero
      add_op(FMT_E5M2, 1'b1, 1'b1, 1'b1, DATA_FP_FINITE, DATA_FP_FINITE);
      add_op(FMT_E5M2, 1'b1, 1'b1, 1'b1, DATA_ZERO_STEP, DATA_ZERO_STEP);
      add_op(FMT_E4M3, 1'b1, 1'b1, 1'b1, DATA_ZERO_STEP, DATA_ZERO_STEP);
      add_op(FMT_E4M3, 1'b1, 1'b1, 1'b1, DATA_NEG_ZERO, DATA_NEG_ZERO);
      add_op(FMT_E5M2, 1'b1, 1'b1, 1'b1, DATA_NEG_ZERO, DATA_NEG_ZERO);
      add_idle(3);

      // directed: a one-cycle reset, and the next op in the first cycle after it
      add_reset(1);

      // directed: back-to-back drains in every format, each op reloading the drain registers
      for (int f = 0; f < FORMATS; f++) begin
        for (int op = 0; op < 3; op++) begin
          add_op(fmt_e'(f), 1'b1, 1'(op % 2), 1'b1, DATA_PAIR_SPLIT, DATA_PAIR_SPLIT);
        end
      end

      // directed: the next op's step 0 in the drain cycle, loading zero or a new chain
      add_op(FMT_INT8, 1'b1, 1'b1, 1'b1, DATA_EXTREME, DATA_EXTREME);
      add_op(FMT_INT8, 1'b0, 1'b1, 1'b1, DATA_ZERO, DATA_RANDOM);
      add_op(FMT_E5M2, 1'b1, 1'b1, 1'b1, DATA_PAIR_SPLIT, DATA_PAIR_SPLIT);
      add_op(FMT_INT4, 1'b1, 1'b1, 1'b1, DATA_PAIR_SPLIT, DATA_PAIR_SPLIT);
      add_op(FMT_INT4, 1'b1, 1'b0, 1'b0, DATA_RANDOM, DATA_RANDOM);
      add_op(FMT_E4M3, 1'b1, 1'b1, 1'b1, DATA_PAIR_SPLIT, DATA_PAIR_SPLIT);
      add_op(FMT_INT8, 1'b1, 1'b1, 1'b1, DATA_PAIR_SPLIT, DATA_PAIR_SPLIT);
      add_op(FMT_INT8, 1'b1, 1'b1, 1'b0, DATA_RANDOM, DATA_RANDOM);
      add_op(FMT_INT8, 1'b0, 1'b0, 1'b1, DATA_ZERO_FIRST, DATA_RANDOM);
      add_idle(3);
      add_reset(3);

      // random mix
      for (int i = 0; i < N_RANDOM_OPS; i++) begin
        fmt_e fmt;
        bit chain_start;
        data_e a_mode;
        data_e b_mode;
        int gap;

        gap = $urandom_range(0, 19);
        if (gap >= 17) begin
          add_store();
        end else if (gap >= 14) begin
          add_idle($urandom_range(1, 4));
        end

        fmt = random_fmt();
        if (prev_int && $urandom_range(0, 2) != 0) begin
          fmt = prev_fmt;
        end
        chain_start = 1'b1;
        if (prev_int && fmt == prev_fmt && $urandom_range(0, 1) == 1) begin
          chain_start = 1'b0;
        end

        if (fmt == FMT_E4M3 || fmt == FMT_E5M2) begin
          case ($urandom_range(
              0, 5
          ))
            0: begin
              a_mode = DATA_FP_SPECIAL;
              b_mode = DATA_FP_FINITE;
            end
            1: begin
              a_mode = DATA_FP_FINITE;
              b_mode = DATA_FP_SPECIAL;
            end
            2: begin
              a_mode = DATA_SPARSE;
              b_mode = DATA_FP_FINITE;
            end
            3: begin
              a_mode = DATA_ZERO_FIRST;
              b_mode = DATA_FP_FINITE;
            end
            default: begin
              a_mode = DATA_FP_FINITE;
              b_mode = DATA_FP_FINITE;
            end
          endcase
        end else begin
          a_mode = data_e'($urandom_range(0, 5));
          b_mode = ($urandom_range(0, 3) == 0) ? DATA_SPARSE : data_e'($urandom_range(0, 3));
        end
        add_op(fmt, 1'($urandom), 1'($urandom), chain_start, a_mode, b_mode);
      end

      // directed: a scan shift once the last drain has left, and a load after it
      add_idle(3);
      add_scan(SCAN_CYCLES);
      add_idle(2);

      // directed: a zero first K-slice of B, so step 0 has only zero Booth digits, and an
      // all-zero B, each straight after a nonzero op. They follow the random mix, which
      // keeps its draws.
      for (int f = 0; f < FORMATS; f++) begin
        fmt_e fmt;
        fmt = fmt_e'(f);
        add_op(fmt, 1'b1, 1'b0, 1'b1, DATA_RANDOM, DATA_RANDOM);
        add_op(fmt, 1'b0, 1'b1, 1'b1, DATA_RANDOM, DATA_ZERO_FIRST);
        add_op(fmt, 1'b1, 1'b1, 1'b1, DATA_EXTREME, DATA_RANDOM);
        add_op(fmt, 1'b1, 1'b0, 1'b1, DATA_RANDOM, DATA_ZERO);
      end
      add_idle(DRAIN_CYCLES);
    endtask

  endclass

  arr_stimulus stim;
  arr_check checks[$];
  int checks_done;
  bit fp_seen;  // side data is defined once an FP op has loaded it
  arr_check odd_check;  // odd rows leave in this cycle
  arr_check last_drain;
  int drains;
  int odd_beats;
  int held_copies;  // beat 1 while the odd cells already hold the next op
  int reloads[FORMATS];  // drains one op after the last that give the copy a new value
  arr_check last_check;  // the op the accumulators hold, none after a reset
  arr_check copy_check;  // the op the drain registers hold, none after a reset
  int copy_checks;
  a_opnd_t last_a[2][ROWS];  // operand registers of both arrays in the cycle before
  b_opnd_t last_b[2][COLS];
  int operand_holds;
  int idle_checks;
  int idle_after_op;  // idle checks in the cycle after the last step of an op
  int reset_checks;
  int gated_cells;  // cells of a step whose accumulator clock was gated
  int gate_switches[2];  // switches off and on between two steps of one op
  logic last_gate_en;
  beat_t last_beat;  // the beat and reset that the registers took at the last edge
  bit last_reset;
  bit last_scan;
  bit last_drained;  // drain driven with the last beat
  int last_a_edges[2][ROWS];  // edge counts at the last check
  int last_b_edges[2][COLS];
  int last_odd_edges[2][PAIRS][COLS];
  int last_acc_edges[2][ROWS][COLS];
  logic last_acc_en[2][ROWS][COLS];
  a_opnd_t scan_a[ROWS];  // D inputs before a scan edge
  b_opnd_t scan_b[COLS];
  pe_out_t scan_odd[2][PAIRS][COLS];
  win_t scan_sum[2][ROWS][COLS];
  win_t scan_carry[2][ROWS][COLS];
  int clock_checks;
  int scan_checks;
  int scan_registers;  // registers checked in each scan cycle
  int scan_moves[4];  // scan loads that change an A, B, drain or accumulator register

  // CHECKS
  // The loops over cells and pairs are kept as loops in the C++. Unrolled at full size into
  // the coroutine of the main initial block, they took a quarter of an hour to compile.
  task automatic check_slot(arr_check check);
    /*verilator unroll_disable*/
    for (int row = 0; row < ROWS; row++) begin
      /*verilator unroll_disable*/
      for (int col = 0; col < COLS; col++) begin
        win_t pair;
        pair = win_t'(gated_cell[row][col].sum + gated_cell[row][col].carry);
        if (check.fmt inside {FMT_INT8, FMT_INT4}) begin
          if (pair[WORD_W-1:0] !== check.acc[row][col][WORD_W-1:0]) begin
            fail($sformatf(
                 "op %0d %s PE(%0d,%0d) sum %h expected %h",
                 check.op,
                 check.fmt.name(),
                 row,
                 col,
                 pair[WORD_W-1:0],
                 check.acc[row][col][WORD_W-1:0]
                 ));
          end
        end else begin
          if (pair !== check.acc[row][col]) begin
            fail($sformatf(
                 "op %0d %s PE(%0d,%0d) window %h expected %h",
                 check.op,
                 check.fmt.name(),
                 row,
                 col,
                 pair,
                 check.acc[row][col]
                 ));
          end
          if (gated_cell[row][col].side !== check.side[row][col]) begin
            fail($sformatf(
                 "op %0d %s PE(%0d,%0d) side %h expected %h",
                 check.op,
                 check.fmt.name(),
                 row,
                 col,
                 gated_cell[row][col].side,
                 check.side[row][col]
                 ));
          end
        end
      end
    end
    checks_done++;
    if (check.fmt inside {FMT_E4M3, FMT_E5M2}) fp_seen = 1'b1;
  endtask

  // Each bus against the model row it carries in beat 0 (even) or beat 1 (odd).
  task automatic check_bus(arr_check check, int beat_index);
    /*verilator unroll_disable*/
    for (int pair = 0; pair < PAIRS; pair++) begin
      /*verilator unroll_disable*/
      for (int col = 0; col < COLS; col++) begin
        int   row;
        win_t value;
        row   = 2 * pair + beat_index;
        value = win_t'(gated_bus[pair][col].sum + gated_bus[pair][col].carry);
        if (!same_result(check.fmt, value, check.acc[row][col])) begin
          fail($sformatf(
               "op %0d %s beat %0d bus (%0d,%0d) carries %h for row %0d, expected %h",
               check.op,
               check.fmt.name(),
               beat_index,
               pair,
               col,
               value,
               row,
               check.acc[row][col]
               ));
        end
        if (check.fmt inside {FMT_E4M3, FMT_E5M2} &&
            gated_bus[pair][col].side !== check.side[row][col]) begin
          fail($sformatf(
               "op %0d %s beat %0d bus (%0d,%0d) side %h for row %0d, expected %h",
               check.op,
               check.fmt.name(),
               beat_index,
               pair,
               col,
               gated_bus[pair][col].side,
               row,
               check.side[row][col]
               ));
        end
      end
    end
  endtask

  // Beat 0, with the reload count of a drain one op after the last
  task automatic check_even_beat(arr_check check);
    bit new_copy;
    check_bus(check, 0);
    new_copy = 1'b0;
    if (last_drain != null && check.cycle - last_drain.cycle == STEPS) begin
      /*verilator unroll_disable*/
      for (int pair = 0; pair < PAIRS; pair++) begin
        /*verilator unroll_disable*/
        for (int col = 0; col < COLS; col++) begin
          if (!same_result(
                  check.fmt, check.acc[2*pair+1][col], last_drain.acc[2*pair+1][col]
              )) begin
            new_copy = 1'b1;
          end
        end
      end
    end
    if (new_copy) reloads[check.fmt]++;
    last_drain = check;
    drains++;
  endtask

  // Beat 1, with the count of drains whose odd cells have moved on already
  task automatic check_odd_beat(arr_check check);
    bit moved;
    check_bus(check, 1);
    moved = 1'b0;
    /*verilator unroll_disable*/
    for (int pair = 0; pair < PAIRS; pair++) begin
      /*verilator unroll_disable*/
      for (int col = 0; col < COLS; col++) begin
        win_t odd_value;
        odd_value = win_t'(gated_cell[2*pair+1][col].sum + gated_cell[2*pair+1][col].carry);
        if (!same_result(check.fmt, odd_value, check.acc[2*pair+1][col])) moved = 1'b1;
      end
    end
    if (moved) held_copies++;
    odd_beats++;
  endtask

  // Every cell and the op register against the beat, reset and gating enable of the cycle
  // before. A cell whose copy of the enable is low must clock its accumulator in every step.
  task automatic check_controls(beat_t last, bit last_reset, logic last_gate);
    bit       array_step;
    pe_ctl_t  want;
    arr_ctl_t want_op;
    array_step = !last_reset && last.ctl.valid && !last.ctl.store;
    want.valid = array_step;
    want.load = array_step && last.ctl.chain_start && last.ctl.step == '0;
    want.fp = array_step && last.ctl.fmt inside {FMT_E4M3, FMT_E5M2};
    want_op = array_step ? last.ctl : '0;
    if (op_gated !== want_op || op_free !== want_op) begin
      fail($sformatf("op register %h (gated) %h (free), expected %h", op_gated, op_free, want_op));
    end
    /*verilator unroll_disable*/
    for (int row = 0; row < ROWS; row++) begin
      /*verilator unroll_disable*/
      for (int col = 0; col < COLS; col++) begin
        if (gated_step[row][col] !== want || free_step[row][col] !== want) begin
          fail($sformatf(
               "PE(%0d,%0d) step control %b (gated) %b (free), expected %b",
               row,
               col,
               gated_step[row][col],
               free_step[row][col],
               want
               ));
        end
        if (gated_gate[row][col] !== (last_gate && !last_reset) || free_gate[row][col] !== 1'b0)
        begin
          fail($sformatf(
               "PE(%0d,%0d) gating enable %b (gated) %b (free), expected %b",
               row,
               col,
               gated_gate[row][col],
               free_gate[row][col],
               last_gate && !last_reset
               ));
        end
        if (want.valid && (!free_clock[row][col] || (!gated_gate[row][col] &&
                                                      !gated_clock[row][col]))) begin
          fail($sformatf("PE(%0d,%0d) gated a step with gating off", row, col));
        end
        if (want.valid && !gated_clock[row][col]) gated_cells++;
      end
    end
  endtask

  // A cell output against the model result of one cell of an op, with its FP side data.
  function automatic bit holds_row(arr_check check, pe_out_t value, int row, int col);
    if (!same_result(check.fmt, win_t'(value.sum + value.carry), check.acc[row][col])) begin
      return 1'b0;
    end
    return !(check.fmt inside {FMT_E4M3, FMT_E5M2}) || value.side === check.side[row][col];
  endfunction

  // With no step the accumulators hold the result of the last op.
  task automatic check_idle(arr_check check);
    /*verilator unroll_disable*/
    for (int row = 0; row < ROWS; row++) begin
      /*verilator unroll_disable*/
      for (int col = 0; col < COLS; col++) begin
        win_t pair;
        pair = win_t'(gated_cell[row][col].sum + gated_cell[row][col].carry);
        if (!holds_row(check, gated_cell[row][col], row, col)) begin
          fail($sformatf(
               "idle PE(%0d,%0d) moved from op %0d %s, holds %h expected %h",
               row,
               col,
               check.op,
               check.fmt.name(),
               pair,
               check.acc[row][col]
               ));
        end
      end
    end
    idle_checks++;
  endtask

  // The operand registers take their clock only for a step, reset or not.
  task automatic check_operands(bit hold);
    /*verilator unroll_disable*/
    for (int row = 0; row < ROWS; row++) begin
      if (hold && (gated_a[row] !== last_a[0][row] || free_a[row] !== last_a[1][row])) begin
        fail($sformatf("A operand register %0d changed with no step", row));
      end
      last_a[0][row] = gated_a[row];
      last_a[1][row] = free_a[row];
    end
    /*verilator unroll_disable*/
    for (int col = 0; col < COLS; col++) begin
      if (hold && (gated_b[col] !== last_b[0][col] || free_b[col] !== last_b[1][col])) begin
        fail($sformatf("B operand register %0d changed with no step", col));
      end
      last_b[0][col] = gated_b[col];
      last_b[1][col] = free_b[col];
    end
    if (hold) operand_holds++;
  endtask

  // Outside beat 1 every bus carries its even row, in reset too.
  task automatic check_even_rows();
    /*verilator unroll_disable*/
    for (int pair = 0; pair < PAIRS; pair++) begin
      /*verilator unroll_disable*/
      for (int col = 0; col < COLS; col++) begin
        if (gated_bus[pair][col] !== gated_cell[2*pair][col] ||
            free_bus[pair][col] !== free_cell[2*pair][col]) begin
          fail($sformatf("bus (%0d,%0d) is not row %0d outside beat 1", pair, col, 2 * pair));
        end
      end
    end
  endtask

  // The drain registers load in beat 0 only, so they hold the odd rows of the last drain
  // while the odd cells move on.
  task automatic check_copies(arr_check check);
    /*verilator unroll_disable*/
    for (int pair = 0; pair < PAIRS; pair++) begin
      /*verilator unroll_disable*/
      for (int col = 0; col < COLS; col++) begin
        win_t gated_value;
        win_t free_value;
        win_t want;
        bit   held;
        gated_value = win_t'(gated_odd[pair][col].sum + gated_odd[pair][col].carry);
        free_value = win_t'(free_odd[pair][col].sum + free_odd[pair][col].carry);
        want = check.acc[2*pair+1][col];
        held = holds_row(check, gated_odd[pair][col], 2 * pair + 1, col) &&
            holds_row(check, free_odd[pair][col], 2 * pair + 1, col);
        if (!held) begin
          fail($sformatf(
               "drain register (%0d,%0d) holds %h (gated) %h (free), not row %0d of op %0d, %h",
               pair,
               col,
               gated_value,
               free_value,
               2 * pair + 1,
               check.op,
               want
               ));
        end
      end
    end
    copy_checks++;
  endtask

  // Gating must never change what the array holds or drives, in any cycle.
  function automatic bit outputs_differ(pe_out_t gated, pe_out_t free);
    return win_t'(gated.sum + gated.carry) !== win_t'(free.sum + free.carry) ||
        (fp_seen && gated.side !== free.side);
  endfunction

  task automatic check_gating();
    /*verilator unroll_disable*/
    for (int row = 0; row < ROWS; row++) begin
      /*verilator unroll_disable*/
      for (int col = 0; col < COLS; col++) begin
        if (outputs_differ(gated_cell[row][col], free_cell[row][col])) begin
          fail($sformatf("gated and free arrays differ at PE(%0d,%0d)", row, col));
        end
      end
    end
    /*verilator unroll_disable*/
    for (int pair = 0; pair < PAIRS; pair++) begin
      /*verilator unroll_disable*/
      for (int col = 0; col < COLS; col++) begin
        if (outputs_differ(gated_bus[pair][col], free_bus[pair][col])) begin
          fail($sformatf("gated and free arrays differ on bus (%0d,%0d)", pair, col));
        end
      end
    end
  endtask

  // SCAN
  // Every register clock against its enable before the edge, or the scan enable. The
  // operand clocks run for a step even in reset. The first call only takes the counts.
  task automatic check_clocks(bit compare, bit step, bit drained, bit scan);
    /*verilator unroll_disable*/
    for (int side = 0; side < 2; side++) begin
      /*verilator unroll_disable*/
      for (int row = 0; row < ROWS; row++) begin
        if (compare && a_edges[side][row] - last_a_edges[side][row] != int'(step || scan)) begin
          fail($sformatf(
               "A operand clock %0d of array %0d ran %0d times, expected %0d",
               row,
               side,
               a_edges[side][row] - last_a_edges[side][row],
               step || scan
               ));
        end
        last_a_edges[side][row] = a_edges[side][row];
      end
      /*verilator unroll_disable*/
      for (int col = 0; col < COLS; col++) begin
        if (compare && b_edges[side][col] - last_b_edges[side][col] != int'(step || scan)) begin
          fail($sformatf(
               "B operand clock %0d of array %0d ran %0d times, expected %0d",
               col,
               side,
               b_edges[side][col] - last_b_edges[side][col],
               step || scan
               ));
        end
        last_b_edges[side][col] = b_edges[side][col];
      end
      /*verilator unroll_disable*/
      for (int pair = 0; pair < PAIRS; pair++) begin
        /*verilator unroll_disable*/
        for (int col = 0; col < COLS; col++) begin
          int edges;
          edges = odd_edges[side][pair][col] - last_odd_edges[side][pair][col];
          if (compare && edges != int'(drained || scan)) begin
            fail($sformatf(
                 "drain register clock (%0d,%0d) of array %0d ran %0d times, expected %0d",
                 pair,
                 col,
                 side,
                 edges,
                 drained || scan
                 ));
          end
          last_odd_edges[side][pair][col] = odd_edges[side][pair][col];
        end
      end
      /*verilator unroll_disable*/
      for (int row = 0; row < ROWS; row++) begin
        /*verilator unroll_disable*/
        for (int col = 0; col < COLS; col++) begin
          int edges;
          edges = acc_edges[side][row][col] - last_acc_edges[side][row][col];
          if (compare && edges != int'(last_acc_en[side][row][col] || scan)) begin
            fail($sformatf(
                 "PE(%0d,%0d) accumulator clock of array %0d ran %0d times, expected %0d",
                 row,
                 col,
                 side,
                 edges,
                 last_acc_en[side][row][col] || scan
                 ));
          end
          last_acc_edges[side][row][col] = acc_edges[side][row][col];
          last_acc_en[side][row][col] = (side == 0) ? gated_clock[row][col] : free_clock[row][col];
        end
      end
    end
    if (compare) clock_checks++;
  endtask

  // D inputs of every register before a scan edge, with the count of those that differ from
  // the register. The operands are the same for both arrays.
  task automatic sample_scan();
    /*verilator unroll_disable*/
    for (int row = 0; row < ROWS; row++) begin
      scan_a[row] = a_opnd[row];
      if (gated_a[row] !== scan_a[row]) scan_moves[0]++;
    end
    /*verilator unroll_disable*/
    for (int col = 0; col < COLS; col++) begin
      scan_b[col] = b_opnd[col];
      if (gated_b[col] !== scan_b[col]) scan_moves[1]++;
    end
    /*verilator unroll_disable*/
    for (int pair = 0; pair < PAIRS; pair++) begin
      /*verilator unroll_disable*/
      for (int col = 0; col < COLS; col++) begin
        scan_odd[0][pair][col] = gated_cell[2*pair+1][col];
        scan_odd[1][pair][col] = free_cell[2*pair+1][col];
        if (gated_odd[pair][col] !== scan_odd[0][pair][col]) scan_moves[2]++;
      end
    end
    /*verilator unroll_disable*/
    for (int row = 0; row < ROWS; row++) begin
      /*verilator unroll_disable*/
      for (int col = 0; col < COLS; col++) begin
        scan_sum[0][row][col]   = gated_sum_next[row][col];
        scan_sum[1][row][col]   = free_sum_next[row][col];
        scan_carry[0][row][col] = gated_carry_next[row][col];
        scan_carry[1][row][col] = free_carry_next[row][col];
        if (gated_cell[row][col].sum !== scan_sum[0][row][col]) scan_moves[3]++;
      end
    end
  endtask

  // After a scan edge every operand register, drain register and accumulator pair holds the
  // D input it had before the edge. check_clocks has seen exactly one edge on each.
  task automatic check_scan();
    /*verilator unroll_disable*/
    for (int row = 0; row < ROWS; row++) begin
      if (gated_a[row] !== scan_a[row] || free_a[row] !== scan_a[row]) begin
        fail($sformatf("A operand register %0d missed a scan load", row));
      end
    end
    /*verilator unroll_disable*/
    for (int col = 0; col < COLS; col++) begin
      if (gated_b[col] !== scan_b[col] || free_b[col] !== scan_b[col]) begin
        fail($sformatf("B operand register %0d missed a scan load", col));
      end
    end
    /*verilator unroll_disable*/
    for (int pair = 0; pair < PAIRS; pair++) begin
      /*verilator unroll_disable*/
      for (int col = 0; col < COLS; col++) begin
        if (gated_odd[pair][col] !== scan_odd[0][pair][col] ||
            free_odd[pair][col] !== scan_odd[1][pair][col]) begin
          fail($sformatf("drain register (%0d,%0d) missed a scan load", pair, col));
        end
      end
    end
    /*verilator unroll_disable*/
    for (int row = 0; row < ROWS; row++) begin
      /*verilator unroll_disable*/
      for (int col = 0; col < COLS; col++) begin
        if (gated_cell[row][col].sum !== scan_sum[0][row][col] ||
            gated_cell[row][col].carry !== scan_carry[0][row][col] ||
            free_cell[row][col].sum !== scan_sum[1][row][col] ||
            free_cell[row][col].carry !== scan_carry[1][row][col]) begin
          fail($sformatf("PE(%0d,%0d) accumulator missed a scan load", row, col));
        end
      end
    end
    scan_registers = 2 * (ROWS + COLS + PAIRS * COLS + ROWS * COLS);
    scan_checks++;
  endtask

  // MAIN
  initial begin
    cycle = 0;
    rst_n = 1'b0;
    beat  = '0;
    drain = '0;
    gate_en = 1'b1;
    scan_en = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    stim = new(cycle);
    stim.build_script();
    checks = stim.checks;
    last_beat = '0;
    last_reset = 1'b0;
    last_gate_en = 1'b1;
    last_scan = 1'b0;
    last_drained = 1'b0;

    // The drain of an op is driven in its t+18, the cycle of its check.
    foreach (stim.script[i]) begin
      bit op_ended;
      if (cycle != stim.start_cycle + i) fail("script out of step");
      check_controls(last_beat, last_reset, last_gate_en);
      check_clocks(i > 0, last_beat.ctl.valid && !last_beat.ctl.store, last_drained, last_scan);
      if (last_scan) check_scan();
      check_operands(i > 0 && !(last_beat.ctl.valid && !last_beat.ctl.store) && !last_scan);
      if (last_reset) reset_checks++;
      // A scan edge loads the accumulators and drain registers with no op.
      if (last_reset || last_scan) begin
        last_check = null;
        copy_check = null;
      end
      drain = '0;
      if (odd_check != null) begin
        check_odd_beat(odd_check);
        copy_check = odd_check;
        odd_check  = null;
      end else begin
        check_even_rows();
      end
      if (copy_check != null) check_copies(copy_check);
      op_ended = 1'b0;
      if (checks.size() > 0 && checks[0].cycle == cycle) begin
        arr_check check;
        check = checks.pop_front();
        check_slot(check);
        last_check = check;
        op_ended   = 1'b1;
        if (check.drain) begin
          check_even_beat(check);
          drain.valid = 1'b1;
          drain.c_tile = c_tile_t'($urandom);
          drain.fmt = check.fmt;
          odd_check = check;
        end
      end
      if (last_check != null && !(last_beat.ctl.valid && !last_beat.ctl.store)) begin
        check_idle(last_check);
        if (op_ended) idle_after_op++;
      end
      if (checks_done > 0) check_gating();
      beat = stim.script[i];
      rst_n = !stim.in_reset[i];
      // Gating is on most of the time. A switch driven with a later step of an op reaches
      // the cells between two steps of that op.
      if ($urandom_range(0, gate_en ? 31 : 7) == 0) begin
        gate_en = !gate_en;
        if (!stim.in_reset[i] && beat.ctl.valid && !beat.ctl.store && beat.ctl.step != '0) begin
          gate_switches[gate_en]++;
        end
      end
      scan_en = stim.in_scan[i];
      if (scan_en && drain.valid) fail("drain driven in a scan cycle");
      last_beat = beat;
      last_reset = stim.in_reset[i];
      last_gate_en = gate_en;
      last_scan = scan_en;
      last_drained = drain.valid;
      // The operand D inputs are read once the beat just driven has settled.
      if (scan_en) begin
        #1;
        sample_scan();
      end
      @(negedge clk);
    end

    if (checks.size() != 0) fail($sformatf("%0d checks never ran", checks.size()));
    if (checks_done != stim.op_count || stim.chained_ops == 0 || stim.store_slots == 0 ||
        stim.zero_first_ops < 4 || stim.zero_step_ops != 4 ||
        stim.zero_b_ops != 2 * FORMATS) begin
      fail($sformatf(
           "coverage: %0d checks, %0d chained, %0d stores, %0d zero first, %0d zero step, %0d zero B",
           checks_done,
           stim.chained_ops,
           stim.store_slots,
           stim.zero_first_ops,
           stim.zero_step_ops,
           stim.zero_b_ops
           ));
    end
    if (reset_checks != stim.reset_cycles || reset_checks == 0 || idle_after_op == 0 ||
        copy_checks == 0 || operand_holds == 0) begin
      fail($sformatf(
           "coverage: %0d of %0d reset cycles, %0d idle after an op, %0d copy, %0d operand holds",
           reset_checks,
           stim.reset_cycles,
           idle_after_op,
           copy_checks,
           operand_holds
           ));
    end
    if (scan_checks != stim.scan_cycles || scan_checks == 0 || scan_moves[0] == 0 ||
        scan_moves[1] == 0 || scan_moves[2] == 0 || scan_moves[3] == 0) begin
      fail($sformatf(
           "coverage: %0d of %0d scan cycles, new values A %0d B %0d drain %0d accumulator %0d",
           scan_checks,
           stim.scan_cycles,
           scan_moves[0],
           scan_moves[1],
           scan_moves[2],
           scan_moves[3]
           ));
    end
    if (gated_cells == 0 || gate_switches[0] == 0 || gate_switches[1] == 0) begin
      fail($sformatf("coverage: %0d gated cells, %0d switches off and %0d on inside an op",
                     gated_cells, gate_switches[0], gate_switches[1]));
    end
    if (drains != stim.op_count - stim.chained_ops || odd_beats != drains ||
        held_copies < FORMATS || reloads[FMT_INT8] == 0 || reloads[FMT_INT4] == 0 ||
        reloads[FMT_E4M3] == 0 || reloads[FMT_E5M2] == 0) begin
      fail($sformatf(
           "coverage: %0d drains, %0d odd beats, %0d held copies, reloads %0d %0d %0d %0d",
           drains,
           odd_beats,
           held_copies,
           reloads[FMT_INT8],
           reloads[FMT_INT4],
           reloads[FMT_E4M3],
           reloads[FMT_E5M2]
           ));
    end
    $display(
        "%0d ops checked, %0d chained, %0d store slots, %0d zero first K-slices, %0d zero steps, %0d zero B",
        checks_done, stim.chained_ops, stim.store_slots, stim.zero_first_ops, stim.zero_step_ops,
        stim.zero_b_ops);
    $display("%0d drains, %0d held copies, reloads INT8 %0d INT4 %0d E4M3 %0d E5M2 %0d", drains,
             held_copies, reloads[FMT_INT8], reloads[FMT_INT4], reloads[FMT_E4M3],
             reloads[FMT_E5M2]);
    $display("%0d idle cycles checked, %0d of them after an op, %0d reset cycles", idle_checks,
             idle_after_op, reset_checks);
    $display("%0d cycles with the drain registers checked, %0d with the operand registers held",
             copy_checks, operand_holds);
    $display("%0d gated cell steps, gating switched off %0d and on %0d times inside an op",
             gated_cells, gate_switches[0], gate_switches[1]);
    $display("%0d cycles with every register clock checked, %0d scan cycles of %0d registers",
             clock_checks, scan_checks, scan_registers);
    $display("scan loads with a new value: A %0d, B %0d, drain %0d, accumulator %0d",
             scan_moves[0], scan_moves[1], scan_moves[2], scan_moves[3]);
    $display("RESULT: PASS tb_arr");
    $finish;
  end

endmodule
