// Result stage testbench: random tile port traffic and drains against an array model.
module tb_res #(
    parameter int ROWS = mxu_pkg::ROWS,
    parameter int COLS = mxu_pkg::COLS
);
  import mxu_pkg::*;
  import mxu_res_vectors_pkg::*;

  localparam int PAIRS = ROWS / 2;
  localparam int PERIOD = 16;  // drain spacing of back-to-back MMAs
  localparam int TIMEOUT = 200_000;
  localparam int RANDOM_CYCLES = 3000;
  localparam int FP_DRAINS = 48;
  localparam int MAX_REPORTS = 10;
  localparam c_tile_t FIRST_TILE = 2'd1;  // directed drains
  localparam c_tile_t SECOND_TILE = 2'd2;
  localparam c_tile_t SPARE_TILE = 2'd3;

  typedef logic [WORD_W-1:0] word_t;

  // One planned or running drain
  typedef struct {
    bit      active;
    int      cycle;
    c_tile_t tile;
    fmt_e    fmt;
    bit      prepared;            // C written by the bench in the 16 cycles before
    pe_out_t pe[ROWS][COLS];
    word_t   c[ROWS][COLS];
    word_t   result[ROWS][COLS];
    bit      known[ROWS];
    fflags_t fflags;
  } drain_plan_t;

  logic                                clk;
  logic                                rst_n;
  arr_ctl_t                            arr_ctl;
  drain_t                              drain_next;
  pe_out_t       [PAIRS-1:0][COLS-1:0] drain_bus;
  czero_t                              czero;
  crow_rd_t                            crow_rd;
  crow_rd_data_t                       crow_rd_data;
  crow_wr_t                            crow_wr;
  fflags_t                             fflags_set;

  mxu_res #(
      .ROWS(ROWS),
      .COLS(COLS)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_arr_ctl     (arr_ctl),
      .i_drain_next  (drain_next),
      .i_drain_bus   (drain_bus),
      .i_czero       (czero),
      .i_crow_rd     (crow_rd),
      .o_crow_rd_data(crow_rd_data),
      .i_crow_wr     (crow_wr),
      .o_fflags_set  (fflags_set)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // MODEL STATE
  word_t model[N_C_TILES][ROWS][COLS];
  bit known[N_C_TILES][ROWS];
  drain_plan_t plan;  // next drain
  drain_plan_t flight;  // drain between capture and write-back
  lane_vector_t pool_e4m3[$];
  lane_vector_t pool_e5m2[$];
  int pool_index[2];

  // expected row read
  bit exp_valid;
  bit exp_store;
  row_idx_t exp_row;
  bit exp_check;
  bit exp_lenient;
  bit exp_sweep;
  word_t exp_old[COLS];
  word_t exp_new[COLS];

  fflags_t fflags_seen;
  bit chain_plans;  // plan the next prepared drain as each one starts
  bit force_access;  // read and write in this cycle
  bit directed_chain;  // plan the second directed drain as the first one starts
  bit beat_writes;  // a load write to another tile in each beat
  bit force_read;  // read force_read_tile, force_read_row
  c_tile_t force_read_tile;
  row_idx_t force_read_row;
  bit force_zero;  // clear force_zero_tile
  c_tile_t force_zero_tile;
  bit visible;  // a drained tile became visible this cycle
  c_tile_t visible_tile;
  int cycle;
  int errors;
  int drains;
  int random_drains;
  int fp_drains;
  int reads_checked;
  int cover_rd_wr_same_cycle;
  int cover_wr_before_drain;
  int cover_wr_beat[2];
  int sweep_reads;
  int cover_read_at_visible;
  int cover_lenient_reads;

  function automatic void fail(input string text);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic pe_out_t random_pe();
    return pe_out_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
  endfunction

  // VECTOR FILES
  task automatic read_cases(input string path);
    lane_vector_t vectors[$];
    read_lane_vectors("tb_res", path, vectors);
    foreach (vectors[n]) begin
      if (vectors[n].fmt == FMT_E4M3) pool_e4m3.push_back(vectors[n]);
      if (vectors[n].fmt == FMT_E5M2) pool_e5m2.push_back(vectors[n]);
    end
  endtask

  function automatic lane_vector_t next_vector(input fmt_e fmt);
    lane_vector_t v;
    if (fmt == FMT_E4M3) begin
      v = pool_e4m3[pool_index[0]];
      pool_index[0] = (pool_index[0] + 1) % pool_e4m3.size();
    end else begin
      v = pool_e5m2[pool_index[1]];
      pool_index[1] = (pool_index[1] + 1) % pool_e5m2.size();
    end
    return v;
  endfunction

  // PLANNING
  // A random drain takes C from the model. A prepared drain writes its C rows through
  // the load port first, so FP vectors can supply both C and the expected result.
  function automatic void plan_drain(input int at, input bit prepared, input bit fp_allowed);
    int pick;
    lane_vector_t v;
    plan.active = 1'b1;
    plan.cycle = at;
    plan.prepared = prepared;
    plan.tile = prepared ? c_tile_t'(drains % N_C_TILES) :
        c_tile_t'($urandom_range(0, N_C_TILES - 1));
    pick = fp_allowed ? $urandom_range(0, 3) : $urandom_range(0, 1);
    plan.fmt = fmt_e'(pick);
    plan.fflags = '0;
    // Loops over rows, columns and pairs stay loops in the C++, here and below. Unrolled at
    // full size into every call of step, they took minutes to compile.
    /*verilator unroll_disable*/
    for (int r = 0; r < ROWS; r++) begin
      /*verilator unroll_disable*/
      for (int c = 0; c < COLS; c++) begin
        if (plan.fmt inside {FMT_E4M3, FMT_E5M2}) begin
          v = next_vector(plan.fmt);
          plan.pe[r][c] = v.pe;
          plan.c[r][c] = v.c;
          plan.result[r][c] = v.result;
          plan.fflags |= v.fflags;
        end else begin
          plan.pe[r][c] = random_pe();
          plan.c[r][c]  = $urandom;
        end
      end
    end
  endfunction

  // An INT drain whose words carry their tile, row and column, so that a swap of even
  // and odd rows, of pairs or of halves changes the result.
  function automatic void plan_directed(input int at, input c_tile_t tile, input fmt_e fmt);
    plan.active = 1'b1;
    plan.cycle = at;
    plan.prepared = 1'b1;
    plan.tile = tile;
    plan.fmt = fmt;
    plan.fflags = '0;
    /*verilator unroll_disable*/
    for (int r = 0; r < ROWS; r++) begin
      /*verilator unroll_disable*/
      for (int c = 0; c < COLS; c++) begin
        plan.pe[r][c].sum = {44'(r + 1) << 4, 8'(r), 8'(c), 8'(tile), 8'h11};
        plan.pe[r][c].carry = {44'hF_FFFF_FFFF, 8'(c), 8'(3 * r + 1), 8'h00, 8'h20};
        plan.pe[r][c].side = fp_side_t'($urandom);
        plan.c[r][c] = {8'hC0 | 8'(tile), 8'(r), 8'(c), 8'(r * COLS + c)};
      end
    end
  endfunction

  // The scoreboard lands no write to a drained tile from its drain cycle to the odd-row
  // write-back.
  function automatic bit write_blocked(input c_tile_t tile);
    return flight.active && flight.tile == tile && cycle >= flight.cycle
        && cycle <= flight.cycle + 3;
  endfunction

  // CHECKERS
  task automatic check_outputs();
    if (crow_rd_data.valid !== exp_valid) begin
      fail($sformatf("read valid %b, expected %b", crow_rd_data.valid, exp_valid));
    end else if (exp_valid) begin
      reads_checked++;
      if (exp_sweep && exp_check && !exp_lenient) sweep_reads++;
      if (crow_rd_data.store !== exp_store || crow_rd_data.row !== exp_row) begin
        fail("read store or row differs");
      end
      /*verilator unroll_disable*/
      for (int c = 0; c < 16; c++) begin
        word_t got;
        got = crow_rd_data.data[WORD_W*c+:WORD_W];
        if (c >= COLS) begin
          if (got !== '0) fail($sformatf("read word %0d beyond the array is %h", c, got));
        end else if (exp_check && got !== exp_old[c] && !(exp_lenient && got === exp_new[c])) begin
          fail($sformatf("row %0d word %0d read %h, expected %h", exp_row, c, got, exp_old[c]));
        end
      end
    end

    if (flight.active && cycle >= flight.cycle && cycle <= flight.cycle + 3) begin
      fflags_seen |= fflags_set;
    end else if (flight.active && cycle == flight.cycle + 4) begin
      if (fflags_seen !== flight.fflags) begin
        fail($sformatf("flags %b, expected %b", fflags_seen, flight.fflags));
      end
      flight.active = 1'b0;
      visible = 1'b1;
      visible_tile = flight.tile;
    end
    if (!(flight.active && cycle <= flight.cycle + 3) && fflags_set !== '0) begin
      fail($sformatf("flags %b outside a drain", fflags_set));
    end
  endtask

  task automatic drive_idle();
    arr_ctl = '0;
    drain_next = '0;
    drain_next.c_tile = c_tile_t'($urandom);
    drain_next.fmt = fmt_e'($urandom);
    czero = '0;
    crow_rd = '0;
    crow_wr = '0;
    /*verilator unroll_disable*/
    for (int p = 0; p < PAIRS; p++) begin
      /*verilator unroll_disable*/
      for (int c = 0; c < COLS; c++) drain_bus[p][c] = random_pe();
    end
  endtask

  // ONE CYCLE
  // Inputs change at the falling edge. Reads and the drain snapshot see the model
  // before this cycle's writes, which land at the next rising edge.
  task automatic step(input bit random_traffic, input bit fp_allowed);
    bit wr_on;
    c_tile_t wr_tile;
    row_idx_t wr_row;
    word_t wr_data[COLS];
    bit zero_on;
    c_tile_t zero_tile;
    bit drain_now;

    @(negedge clk);
    cycle++;
    visible = 1'b0;
    check_outputs();
    drive_idle();
    drain_now = plan.active && cycle == plan.cycle;

    // Drain: snapshot the tile as it stands now
    if (drain_now) begin
      flight = plan;
      fflags_seen = '0;
      drains++;
      /*verilator unroll_disable*/
      for (int r = 0; r < ROWS; r++) begin
        flight.known[r] = known[flight.tile][r];
        /*verilator unroll_disable*/
        for (int c = 0; c < COLS; c++) begin
          if (flight.prepared && model[flight.tile][r][c] !== flight.c[r][c]) begin
            fail("bench error, prepared C was overwritten");
          end
          if (!(flight.fmt inside {FMT_E4M3, FMT_E5M2})) begin
            pe_out_t pair;
            pair = flight.pe[r][c];
            flight.result[r][c] = model[flight.tile][r][c] + WORD_W'(pair.sum) + WORD_W'(pair.carry);
          end
        end
      end
      if (flight.fmt inside {FMT_E4M3, FMT_E5M2}) fp_drains++;
      plan.active = 1'b0;
      if (chain_plans) plan_drain(cycle + PERIOD, 1'b1, fp_allowed);
      if (directed_chain) begin
        plan_directed(cycle + PERIOD, SECOND_TILE, FMT_INT4);
        directed_chain = 1'b0;
      end
    end

    // Drain announced a cycle ahead, as the sequencer does
    if (plan.active && cycle == plan.cycle - 1) begin
      drain_next.valid = 1'b1;
      drain_next.c_tile = plan.tile;
      drain_next.fmt = plan.fmt;
    end

    // Drain bus, the even row of each pair in the drain cycle and the odd row next
    if (drain_now) begin
      /*verilator unroll_disable*/
      for (int p = 0; p < PAIRS; p++) begin
        /*verilator unroll_disable*/
        for (int c = 0; c < COLS; c++) drain_bus[p][c] = flight.pe[2*p][c];
      end
    end
    if (flight.active && cycle == flight.cycle + 1) begin
      /*verilator unroll_disable*/
      for (int p = 0; p < PAIRS; p++) begin
        /*verilator unroll_disable*/
        for (int c = 0; c < COLS; c++) drain_bus[p][c] = flight.pe[2*p+1][c];
      end
    end

    // Array steps of the planned op, the last one in the cycle before its drain. In
    // back-to-back drains the next op steps while the previous result passes the lanes.
    if (plan.active && cycle >= plan.cycle - STEPS && cycle < plan.cycle) begin
      arr_ctl.valid = 1'b1;
      arr_ctl.a_tile = in_tile_t'($urandom);
      arr_ctl.b_tile = in_tile_t'($urandom);
      arr_ctl.step = step_t'(cycle - (plan.cycle - STEPS));
      arr_ctl.fmt = plan.fmt;
      arr_ctl.a_signed = 1'($urandom);
      arr_ctl.b_signed = 1'($urandom);
      arr_ctl.chain_start = 1'b1;
    end


    // Load port: preparing the next drain, or random rows
    wr_on = 1'b0;
    if (plan.active && plan.prepared && cycle >= plan.cycle - PERIOD
        && cycle < plan.cycle - PERIOD + ROWS) begin
      wr_on   = 1'b1;
      wr_tile = plan.tile;
      wr_row  = row_idx_t'(cycle - (plan.cycle - PERIOD));
      for (int c = 0; c < COLS; c++) wr_data[c] = plan.c[wr_row][c];
    end else if (force_access || (random_traffic && $urandom_range(0, 1) == 1)) begin
      wr_on   = 1'b1;
      wr_tile = c_tile_t'($urandom_range(0, N_C_TILES - 1));
      // A write in the cycle before a drain must reach the drained rows
      if (plan.active && !plan.prepared && cycle == plan.cycle - 1) begin
        if ($urandom_range(0, 1) == 1) wr_tile = plan.tile;
      end
      wr_row = row_idx_t'($urandom_range(0, ROWS - 1));
      for (int c = 0; c < COLS; c++) wr_data[c] = $urandom;
      if (write_blocked(wr_tile)) wr_on = 1'b0;
    end else if (beat_writes && flight.active && flight.tile != SPARE_TILE
        && cycle >= flight.cycle && cycle <= flight.cycle + 1) begin
      // The row of the beat, in the spare tile
      wr_on   = 1'b1;
      wr_tile = SPARE_TILE;
      wr_row  = row_idx_t'(2 * $urandom_range(0, PAIRS - 1) + cycle - flight.cycle);
      for (int c = 0; c < COLS; c++) wr_data[c] = $urandom;
    end
    if (wr_on) begin
      crow_wr.valid = 1'b1;
      crow_wr.c_tile = wr_tile;
      crow_wr.row = wr_row;
      for (int c = 0; c < COLS; c++) crow_wr.data[WORD_W*c+:WORD_W] = wr_data[c];
      if (plan.active && cycle == plan.cycle - 1 && wr_tile == plan.tile) cover_wr_before_drain++;
      if (flight.active && cycle >= flight.cycle && cycle <= flight.cycle + 1
          && wr_tile != flight.tile) begin
        cover_wr_beat[cycle-flight.cycle]++;
      end
    end

    // Whole-tile clear on another tile
    zero_on   = 1'b0;
    zero_tile = c_tile_t'($urandom_range(0, N_C_TILES - 1));
    if (force_zero) begin
      zero_on = 1'b1;
      zero_tile = force_zero_tile;
      czero.valid = 1'b1;
      czero.c_tile = zero_tile;
    end else if (random_traffic && $urandom_range(
            0, 19
        ) == 0 && !(wr_on && wr_tile == zero_tile) && !write_blocked(
            zero_tile
        )) begin
      zero_on = 1'b1;
      czero.valid = 1'b1;
      czero.c_tile = zero_tile;
    end

    // Row read, forced onto the last row of a drained tile when it becomes visible
    exp_valid = 1'b0;
    exp_sweep = 1'b0;
    if (force_read) begin
      crow_rd.valid = 1'b1;
      crow_rd.c_tile = force_read_tile;
      crow_rd.row = force_read_row;
      exp_sweep = 1'b1;
    end else if (visible) begin
      crow_rd.valid = 1'b1;
      crow_rd.c_tile = visible_tile;
      crow_rd.row = row_idx_t'(ROWS - 1);
      cover_read_at_visible++;
    end else if (force_access || $urandom_range(0, 9) < 6) begin
      crow_rd.valid = 1'b1;
      crow_rd.c_tile = c_tile_t'($urandom_range(0, N_C_TILES - 1));
      crow_rd.row = row_idx_t'($urandom_range(0, ROWS - 1));
    end
    if (crow_rd.valid) begin
      crow_rd.store = 1'($urandom);
      exp_valid = 1'b1;
      exp_store = crow_rd.store;
      exp_row = crow_rd.row;
      exp_check = known[crow_rd.c_tile][crow_rd.row];
      exp_lenient = flight.active && flight.tile == crow_rd.c_tile && cycle > flight.cycle
          && cycle <= flight.cycle + 3;
      for (int c = 0; c < COLS; c++) begin
        exp_old[c] = model[crow_rd.c_tile][crow_rd.row][c];
        exp_new[c] = flight.result[crow_rd.row][c];
      end
      if (exp_lenient) begin
        exp_check = exp_check || flight.known[crow_rd.row];
        cover_lenient_reads++;
      end
      if (wr_on && wr_tile != crow_rd.c_tile) cover_rd_wr_same_cycle++;
    end

    // Writes landing at the end of this cycle
    if (wr_on) begin
      for (int c = 0; c < COLS; c++) model[wr_tile][wr_row][c] = wr_data[c];
      known[wr_tile][wr_row] = 1'b1;
    end
    if (zero_on) begin
      /*verilator unroll_disable*/
      for (int r = 0; r < ROWS; r++) begin
        /*verilator unroll_disable*/
        for (int c = 0; c < COLS; c++) model[zero_tile][r][c] = '0;
        known[zero_tile][r] = 1'b1;
      end
    end
    if (flight.active && cycle == flight.cycle + 3) begin
      /*verilator unroll_disable*/
      for (int r = 0; r < ROWS; r++) begin
        /*verilator unroll_disable*/
        for (int c = 0; c < COLS; c++) model[flight.tile][r][c] = flight.result[r][c];
        known[flight.tile][r] = flight.known[r];
      end
    end
  endtask

  task automatic reset_cycles(input int count);
    @(negedge clk);
    cycle++;
    rst_n = 1'b0;
    drive_idle();
    repeat (count) begin
      @(negedge clk);
      cycle++;
      if (crow_rd_data.valid !== 1'b0 || fflags_set !== '0) fail("output active in reset");
    end
    rst_n = 1'b1;
    // Tile contents are undefined after reset
    plan.active = 1'b0;
    flight.active = 1'b0;
    exp_valid = 1'b0;
    for (int t = 0; t < N_C_TILES; t++) begin
      for (int r = 0; r < ROWS; r++) known[t][r] = 1'b0;
    end
  endtask

  // STIMULUS
  initial begin
    string dir;
    int next_drain;
    int beat_writes_before[2];
    if (!$value$plusargs("cases=%s", dir)) dir = "dv/tests/cases";
    read_cases({dir, "/res_lane_directed.txt"});
    read_cases({dir, "/res_lane_random.txt"});
    pool_index = '{0, 0};
    errors = 0;
    drains = 0;
    fp_drains = 0;
    cycle = 0;
    flight.active = 1'b0;
    plan.active = 1'b0;
    chain_plans = 1'b0;
    force_access = 1'b0;
    directed_chain = 1'b0;
    beat_writes = 1'b0;
    force_read = 1'b0;
    force_zero = 1'b0;
    sweep_reads = 0;
    rst_n = 1'b0;
    drive_idle();
    repeat (3) @(negedge clk);
    reset_cycles(2);

    // Random traffic, INT drains back to back, reset in mid-drain
    next_drain = cycle + 4;
    for (int n = 0; n < RANDOM_CYCLES; n++) begin
      if (!plan.active && !(flight.active && cycle <= flight.cycle)) begin
        plan_drain(next_drain, 1'b0, 1'b0);
      end
      step(1'b1, 1'b0);
      if (cycle == next_drain) next_drain += ($urandom_range(0, 7) == 0) ? PERIOD + 3 : PERIOD;
      if (n == RANDOM_CYCLES / 2) begin
        // Reset while a drain is between capture and write-back
        while (!(flight.active && cycle == flight.cycle + 1)) step(1'b1, 1'b0);
        reset_cycles(3);
        // The first cycle after reset reads and writes
        force_access = 1'b1;
        step(1'b1, 1'b0);
        force_access = 1'b0;
        next_drain   = cycle + 2;
      end
    end
    while (flight.active) step(1'b1, 1'b0);
    random_drains = drains;

    // Prepared drains every 16 cycles, FP and INT, with random reads
    next_drain = cycle + PERIOD + 1;
    plan_drain(next_drain, 1'b1, 1'b1);
    chain_plans = 1'b1;
    while (drains < random_drains + FP_DRAINS) step(1'b0, 1'b1);
    chain_plans = 1'b0;
    plan.active = 1'b0;
    while (flight.active) step(1'b0, 1'b1);

    // Two coded drains 16 cycles apart into two tiles, with a load write into another
    // tile in every beat. The second drain's C rows are loaded during the first one's beats.
    force_zero = 1'b1;
    force_zero_tile = 2'd0;
    step(1'b0, 1'b0);
    force_zero_tile = SPARE_TILE;
    step(1'b0, 1'b0);
    force_zero = 1'b0;
    beat_writes_before = cover_wr_beat;
    plan_directed(cycle + PERIOD + 1, FIRST_TILE, FMT_INT8);
    directed_chain = 1'b1;
    beat_writes = 1'b1;
    while (plan.active || directed_chain) step(1'b0, 1'b0);
    while (flight.active) step(1'b0, 1'b0);
    beat_writes = 1'b0;
    for (int b = 0; b < 2; b++) begin
      if (cover_wr_beat[b] - beat_writes_before[b] != 2) begin
        fail($sformatf(
             "%0d load writes in beat %0d of the directed drains, expected 2",
             cover_wr_beat[b] - beat_writes_before[b],
             b
             ));
      end
    end

    // Every row of every tile, through both halves
    force_read = 1'b1;
    for (int t = 0; t < N_C_TILES; t++) begin
      for (int r = 0; r < ROWS; r++) begin
        force_read_tile = c_tile_t'(t);
        force_read_row  = row_idx_t'(r);
        step(1'b0, 1'b0);
      end
    end
    force_read = 1'b0;
    step(1'b0, 1'b0);
    if (sweep_reads != N_C_TILES * ROWS) begin
      fail($sformatf(
           "%0d rows checked in the read sweep, expected %0d", sweep_reads, N_C_TILES * ROWS));
    end

    $display("drains %0d (FP %0d), reads checked %0d", drains, fp_drains, reads_checked);
    $display(
        "load write with read of another tile %0d, load write into a tile before its drain %0d",
        cover_rd_wr_same_cycle, cover_wr_before_drain);
    $display("load writes into another tile in beat 0 %0d, in beat 1 %0d", cover_wr_beat[0],
             cover_wr_beat[1]);
    $display("reads at t+22 %0d, reads during write-back %0d", cover_read_at_visible,
             cover_lenient_reads);
    if (cover_rd_wr_same_cycle == 0 || cover_wr_before_drain == 0 || fp_drains == 0
        || cover_lenient_reads == 0 || cover_read_at_visible == 0) begin
      $display("RESULT: FAIL tb_res a cover point was never hit");
      $fatal(1);
    end
    if (errors != 0) begin
      $display("RESULT: FAIL tb_res %0d errors", errors);
      $fatal(1);
    end
    $display("RESULT: PASS tb_res");
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (TIMEOUT) @(posedge clk);
    $display("RESULT: FAIL tb_res watchdog after %0d cycles", TIMEOUT);
    $fatal(1);
  end

endmodule
