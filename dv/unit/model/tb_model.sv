// Checks the reference model against the generated MMA vectors and the register map.
module tb_model;
  import mxu_pkg::*;
  import mxu_ref_pkg::*;
  import mxu_tb_cases_pkg::*;

  localparam int WATCHDOG_CYCLES = 20000;

  logic clk = 1'b0;
  int cycles = 0;
  int failures = 0;
  int checks = 0;
  string first_failure = "";
  mxu_ref_model model;

  always #5 clk = ~clk;

  // WATCHDOG
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("RESULT: FAIL tb_model watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

  // CHECK HELPERS
  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      if (first_failure == "") first_failure = what;
      $display("FAIL: %s", what);
    end
  endfunction

  function automatic uop_t blank_uop(id_t id, op_e op);
    uop_t u = '0;
    u.id = id;
    u.op = op;
    return u;
  endfunction

  function automatic row_data_t pattern_row(int seed);
    row_data_t d;
    for (int n = 0; n < ROW_BYTES; n++) d[8*n+:8] = 8'((seed * 37 + n * 11 + 5) & 8'hFF);
    return d;
  endfunction

  function automatic csr_data_t csr_read(id_t id, csr_addr_t addr, output csr_data_t known);
    uop_t u = blank_uop(id, OP_CSRR);
    result_t r;
    row_data_t mask;
    u.csr_addr = addr;
    model.issued(u);
    check(model.pop_result_mask(r, mask), $sformatf("CSRR 0x%03h returns a result", addr));
    check(r.id == id, $sformatf("CSRR 0x%03h result id", addr));
    check(r.data[ROW_W-1:CSR_W] == '0, $sformatf("CSRR 0x%03h zero-extended", addr));
    known = mask[CSR_W-1:0];
    return r.data[CSR_W-1:0];
  endfunction

  function automatic void csr_write(id_t id, csr_addr_t addr, csr_data_t data);
    uop_t u = blank_uop(id, OP_CSRW);
    u.csr_addr  = addr;
    u.csr_wdata = data;
    model.issued(u);
  endfunction

  function automatic void expect_csr(csr_addr_t addr, csr_data_t value, string what);
    csr_data_t known;
    csr_data_t seen = csr_read(8'hC0, addr, known);
    check(((seen ^ value) & known) == '0 && known == '1, $sformatf(
          "%s: CSR 0x%03h read 0x%08h, expected 0x%08h", what, addr, seen, value));
  endfunction

  // STATUS read with ops taken behind the CSRR before and in its issue cycle
  function automatic csr_data_t status_read(int behind, int in_cycle, bit flush);
    uop_t u = blank_uop(8'h1A, OP_CSRR);
    result_t r;
    row_data_t mask;
    u.csr_addr = CSR_STATUS;
    repeat (behind + 1) model.accepted();
    model.cycle_end();
    model.issued(u);
    repeat (in_cycle) model.accepted();
    if (flush) model.flushed();
    model.cycle_end();
    check(model.pop_result_mask(r, mask), "STATUS returns a result");
    check(mask == '1, "STATUS known on every bit");
    model.flushed();
    model.cycle_end();
    return r.data[CSR_W-1:0];
  endfunction

  function automatic uop_t mem_uop(id_t id, bit write, int tile, addr_t base, addr_t stride,
                                   int row);
    uop_t u = blank_uop(id, write ? OP_STORE : OP_LOAD);
    u.tile   = tile_t'(tile);
    u.base   = base;
    u.stride = stride;
    u.row    = row_idx_t'(row);
    return u;
  endfunction

  function automatic mem_done_t done_report(id_t id, bit fault, int row, int cause);
    mem_done_t d;
    d.id    = id;
    d.fault = fault;
    d.row   = row_idx_t'(row);
    d.cause = cause_t'(cause);
    return d;
  endfunction

  // VECTOR FILES
  task automatic run_case_file(string path, string expected_fmt);
    mma_case_t cases[$];
    bit readable = read_cases(path, cases);
    check(readable, $sformatf("read %s", path));
    if (!readable) return;

    foreach (cases[n]) begin
      check(cases[n].fmt_name == expected_fmt, $sformatf(
            "%s: format %s in %s", cases[n].name, cases[n].fmt_name, path));
      run_case(cases[n], n);
      @(posedge clk);
    end
    check(cases.size() >= 10, $sformatf("%s holds %0d cases", path, cases.size()));
    $display("%s: %0d cases", path, cases.size());
  endtask

  function automatic void run_case(mma_case_t mma, int index);
    uop_t u = blank_uop(id_t'(index), OP_MMA);
    int   c_tile = index % N_C_TILES;
    int   a_tile = index % N_IN_TILES;
    int   b_tile = (index + 3) % N_IN_TILES;
    int   bad = 0;

    u.fmt      = mma.fmt;
    u.a_signed = mma.a_signed;
    u.b_signed = mma.b_signed;
    u.c_tile   = c_tile_t'(c_tile);
    u.a_tile   = in_tile_t'(a_tile);
    u.b_tile   = in_tile_t'(b_tile);

    model.reset();
    for (int r = 0; r < ROWS; r++) begin
      model.set_row(a_tile, r, mma.a_rows[r]);
      model.set_row(b_tile, r, mma.b_rows[r]);
      model.set_row(FIRST_C_TILE + c_tile, r, mma.c_rows[r]);
    end
    model.issued(u);

    for (int r = 0; r < ROWS; r++) begin
      bit known;
      row_data_t seen = model.get_row(FIRST_C_TILE + c_tile, r, known);
      for (int j = 0; j < WORDS; j++) begin
        if (seen[WORD_W*j+:WORD_W] != mma.d_rows[r][WORD_W*j+:WORD_W]) begin
          if (bad < 4) begin
            $display("  %s C[%0d][%0d] model 0x%08h expected 0x%08h", mma.name, r, j,
                     seen[WORD_W*j+:WORD_W], mma.d_rows[r][WORD_W*j+:WORD_W]);
          end
          bad++;
        end
      end
      check(known, $sformatf("%s: row %0d known", mma.name, r));
    end
    check(bad == 0, $sformatf("%s: %0d words differ", mma.name, bad));
    check(model.get_fflags() == mma.flags, $sformatf(
          "%s: flags %03b expected %03b", mma.name, model.get_fflags(), mma.flags));
    check(model.get_fflags_known() == '1, $sformatf("%s: flags known", mma.name));
  endfunction

  // DIRECTED API CHECKS
  task automatic check_reset_and_csrs();
    csr_data_t known;
    bit known_row;
    int errors;

    model.reset();
    void'(model.get_row(0, 0, known_row));
    check(!known_row, "input tile unknown after reset");
    void'(model.get_row(FIRST_C_TILE + 3, 15, known_row));
    check(!known_row, "C tile unknown after reset");

    expect_csr(CSR_ID, 32'h0410_1010, "ID reset");
    expect_csr(CSR_CFG, 32'h0, "CFG reset");
    expect_csr(CSR_FFLAGS, 32'h0, "FFLAGS reset");
    expect_csr(CSR_RESTART, 32'h0, "RESTART reset");
    expect_csr(CSR_FAULT_INFO, 32'h0, "FAULT_INFO reset");
    expect_csr(12'h006, 32'h0, "unlisted address");
    expect_csr(12'hFFF, 32'h0, "unlisted top address");
    errors = model.errors;
    void'(csr_read(8'h11, CSR_STATUS, known));
    check(model.errors == errors + 1, "STATUS read with its CSRR not queued is a model error");
    check(status_read(0, 0, 1'b0) == 32'h10, "STATUS with nothing behind");
    check(status_read(1, 0, 1'b0) == 32'h11, "STATUS with one op behind");
    check(status_read(6, 1, 1'b0) == 32'h16, "STATUS with an op taken in the issue cycle");
    check(status_read(0, 1, 1'b0) == 32'h10, "STATUS with one op taken in the issue cycle");
    check(status_read(3, 0, 1'b1) == 32'h13, "STATUS with a flush in the issue cycle");

    csr_write(8'h12, CSR_CFG, 32'hFFFF_FFFF);
    expect_csr(CSR_CFG, 32'h1, "CFG keeps GATE_EN only");
    check(model.get_cfg() == 32'h1, "get_cfg");
    csr_write(8'h13, CSR_ID, 32'h0);
    csr_write(8'h14, CSR_RESTART, 32'hF);
    csr_write(8'h15, CSR_FAULT_INFO, 32'hFFFF_FFFF);
    csr_write(8'h16, CSR_STATUS, 32'hFFFF_FFFF);
    csr_write(8'h17, 12'h0FF, 32'hFFFF_FFFF);
    expect_csr(CSR_ID, 32'h0410_1010, "ID read-only");
    expect_csr(CSR_RESTART, 32'h0, "RESTART read-only");
    expect_csr(CSR_FAULT_INFO, 32'h0, "FAULT_INFO read-only");
    csr_write(8'h18, CSR_FFLAGS, 32'hFFFF_FFFF);
    expect_csr(CSR_FFLAGS, 32'h7, "FFLAGS write");
    csr_write(8'h19, CSR_FFLAGS, 32'h2);
    expect_csr(CSR_FFLAGS, 32'h2, "FFLAGS write clears");
    model.set_cfg(32'h0);
    expect_csr(CSR_CFG, 32'h0, "set_cfg");

    model.reset();
    expect_csr(CSR_CFG, 32'h0, "CFG after second reset");
    expect_csr(CSR_FFLAGS, 32'h0, "FFLAGS after second reset");
  endtask

  task automatic check_fflags_sticky();
    uop_t u = blank_uop(8'h20, OP_MMA);
    row_data_t one_row = '0;
    csr_data_t known;

    model.reset();
    one_row[7:0] = 8'h38;  // E4M3 1.0
    for (int r = 0; r < ROWS; r++) begin
      model.set_row(0, r, one_row);
      model.set_row(1, r, one_row);
      model.set_row(FIRST_C_TILE, r, {WORDS{32'h4B80_0000}});  // 2^24, so 2^24 + 1 is inexact
    end
    u.fmt = FMT_E4M3;
    u.a_tile = 0;
    u.b_tile = 1;
    model.issued(u);
    expect_csr(CSR_FFLAGS, 32'h1, "inexact from FP op");

    // an exact op leaves the flag set
    for (int r = 0; r < ROWS; r++) model.set_row(FIRST_C_TILE, r, '0);
    model.issued(u);
    expect_csr(CSR_FFLAGS, 32'h1, "inexact sticky");
    csr_write(8'h21, CSR_FFLAGS, 32'h0);
    expect_csr(CSR_FFLAGS, 32'h0, "cleared by CSRW");

    // INT ops set no flag
    u.fmt = FMT_INT8;
    model.issued(u);
    expect_csr(CSR_FFLAGS, 32'h0, "INT sets no flag");

    // an FP op on unknown C leaves the flags unknown until a CSRW
    model.reset();
    for (int r = 0; r < ROWS; r++) begin
      model.set_row(0, r, one_row);
      model.set_row(1, r, one_row);
    end
    u.fmt = FMT_E5M2;
    model.issued(u);
    void'(csr_read(8'h22, CSR_FFLAGS, known));
    check(known[2:0] == 3'b000, "flags unknown after an op on unknown C");
    csr_write(8'h23, CSR_FFLAGS, 32'h4);
    expect_csr(CSR_FFLAGS, 32'h4, "flags known after CSRW");
  endtask

  task automatic check_load_store();
    localparam addr_t BASE_IN = 64'h0000_1000;
    localparam addr_t BASE_OUT = 64'h0000_8000;
    localparam addr_t BASE_WRAP = 64'hFFFF_FFFF_FFFF_FC20;  // row 15 straddles 2^64
    bit known;
    row_data_t mask;
    row_data_t seen;
    result_t result;

    model.reset();
    for (int r = 0; r < ROWS; r++) model.mem_write(BASE_IN + addr_t'(r * 128), pattern_row(r));
    seen = model.mem_read(BASE_IN + 64, known);
    check(!known, "memory between rows unknown");

    // LOAD of an input tile with a stride
    model.issued(mem_uop(8'h30, 1'b0, 5, BASE_IN, 128, 0));
    check(model.mem_ops_in_flight() == 1, "LOAD in flight");
    model.mem_done(done_report(8'h30, 1'b0, 0, 0));
    check(model.mem_ops_in_flight() == 0, "LOAD done");
    for (int r = 0; r < ROWS; r++) begin
      seen = model.get_row(5, r, known);
      check(known && seen == pattern_row(r), $sformatf("LOAD row %0d", r));
    end

    // STORE back, packed rows
    model.issued(mem_uop(8'h31, 1'b1, 5, BASE_OUT, 64, 0));
    model.mem_done(done_report(8'h31, 1'b0, 0, 0));
    for (int r = 0; r < ROWS; r++) begin
      seen = model.mem_read(BASE_OUT + addr_t'(64 * r), known);
      check(known && seen == pattern_row(r), $sformatf("STORE row %0d", r));
    end

    // stride 0: the highest row wins
    model.issued(mem_uop(8'h32, 1'b1, 5, BASE_OUT, 0, 3));
    model.mem_done(done_report(8'h32, 1'b0, 0, 0));
    seen = model.mem_read(BASE_OUT, known);
    check(known && seen == pattern_row(15), "stride 0 keeps row 15");

    // address wrap inside a row
    model.issued(mem_uop(8'h33, 1'b1, 5, BASE_WRAP, 64, 15));
    model.mem_done(done_report(8'h33, 1'b0, 0, 0));
    seen = model.mem_read(BASE_WRAP + 64 * 15, known);
    check(known && seen == pattern_row(15), "STORE wraps modulo 2^64");
    seen = model.mem_read_mask(64'h0, mask);
    check(mask[255:0] == '1 && seen[255:0] == pattern_row(15) [511:256],
          "wrapped bytes at address 0");

    // LOAD and STORE of a C tile, READC
    model.issued(mem_uop(8'h34, 1'b0, FIRST_C_TILE + 2, BASE_IN, 128, 0));
    model.mem_done(done_report(8'h34, 1'b0, 0, 0));
    begin
      uop_t u = blank_uop(8'h35, OP_READC);
      u.c_tile = 2;
      u.row = 9;
      model.issued(u);
      check(model.pop_result_mask(result, mask), "READC result");
      check(result.id == 8'h35 && result.data == pattern_row(9) && mask == '1, "READC row 9");
      check(!model.pop_result(result), "no further result");
    end

    // ZERO
    begin
      uop_t u = blank_uop(8'h36, OP_ZERO);
      u.c_tile = 2;
      model.issued(u);
      seen = model.get_row(FIRST_C_TILE + 2, 4, known);
      check(known && seen == '0, "ZERO");
    end

    // reserved tiles and op code
    model.issued(mem_uop(8'h37, 1'b0, 13, BASE_IN, 64, 0));
    model.issued(blank_uop(8'h38, OP_RSVD));
    check(model.mem_ops_in_flight() == 0, "reserved ops record nothing");

    // results come in issue order
    begin
      uop_t u = blank_uop(8'h39, OP_READC);
      u.c_tile = 2;
      model.issued(u);
      u = blank_uop(8'h3A, OP_CSRR);
      u.csr_addr = CSR_ID;
      model.issued(u);
      check(model.pop_result(result) && result.id == 8'h39, "READC result first");
      check(model.pop_result(result) && result.id == 8'h3A, "CSRR result second");
    end
  endtask

  task automatic check_faults();
    localparam addr_t BASE = 64'h0004_0000;
    localparam addr_t BASE_OUT = 64'h0008_0000;
    bit known;
    row_data_t seen;
    result_t result;
    int errors_before;

    model.reset();
    for (int r = 0; r < ROWS; r++) model.mem_write(BASE + addr_t'(64 * r), pattern_row(r + 40));

    // LOAD fault on row 5, then replay from row 5
    model.issued(mem_uop(8'h40, 1'b0, 2, BASE, 64, 0));
    model.mem_done(done_report(8'h40, 1'b1, 5, 9));
    check(model.trap_pending(), "fault pending a trap");
    for (int r = 0; r < ROWS; r++) begin
      seen = model.get_row(2, r, known);
      check(known == (r < 5), $sformatf("faulted LOAD row %0d known only below row 5", r));
      if (r < 5) check(seen == pattern_row(r + 40), $sformatf("faulted LOAD row %0d data", r));
    end
    check(model.trap(8'h40), "trap names the faulted LOAD");
    expect_csr(CSR_RESTART, 32'h5, "RESTART");
    expect_csr(CSR_FAULT_INFO, 32'h0009_2240, "FAULT_INFO of LOAD tile 2");
    model.issued(mem_uop(8'h40, 1'b0, 2, BASE, 64, 5));
    model.mem_done(done_report(8'h40, 1'b0, 0, 0));
    for (int r = 0; r < ROWS; r++) begin
      seen = model.get_row(2, r, known);
      check(known && seen == pattern_row(r + 40), $sformatf("replayed LOAD row %0d", r));
    end

    // two faulted ops reported youngest first: the trap takes the older
    model.issued(mem_uop(8'h41, 1'b1, 2, BASE_OUT, 64, 0));
    model.issued(mem_uop(8'h42, 1'b0, FIRST_C_TILE + 1, BASE, 64, 0));
    model.mem_done(done_report(8'h42, 1'b1, 15, 3));
    model.mem_done(done_report(8'h41, 1'b1, 12, 7));
    for (int r = 0; r < ROWS; r++) begin
      seen = model.mem_read(BASE_OUT + addr_t'(64 * r), known);
      check(known == (r < 12), $sformatf("faulted STORE row %0d known only below row 12", r));
      if (r < 12) check(seen == pattern_row(r + 40), $sformatf("faulted STORE row %0d data", r));
    end
    void'(model.get_row(FIRST_C_TILE + 1, 14, known));
    check(known, "row 14 of the LOAD below its restart row");
    void'(model.get_row(FIRST_C_TILE + 1, 15, known));
    check(!known, "row 15 of the LOAD at its restart row");
    check(model.trap(8'h41), "trap names the oldest faulted op");
    check(!model.trap_pending(), "trap consumed both faults");
    expect_csr(CSR_RESTART, 32'hC, "RESTART of the STORE");
    expect_csr(CSR_FAULT_INFO, 32'h0007_3241, "FAULT_INFO of the STORE");

    // the trap of the wrong id is an error
    model.issued(mem_uop(8'h43, 1'b0, 4, BASE, 64, 0));
    model.mem_done(done_report(8'h43, 1'b1, 0, 1));
    errors_before = model.errors;
    check(!model.trap(8'h44), "wrong trap id is refused");
    check(model.errors == errors_before + 1, "wrong trap id counted");

    // a report with no op in flight is an error
    errors_before = model.errors;
    model.mem_done(done_report(8'h45, 1'b0, 0, 0));
    check(model.errors == errors_before + 1, "stray report counted");

    // reset with a STORE in flight forgets its rows
    model.issued(mem_uop(8'h46, 1'b1, 2, BASE_OUT, 64, 4));
    model.reset();
    seen = model.mem_read(BASE_OUT + 64 * 2, known);
    check(known && seen == pattern_row(42), "row below the STORE start row survives reset");
    seen = model.mem_read(BASE_OUT + 64 * 4, known);
    check(!known, "row of a STORE in flight at reset unknown");
    check(model.mem_ops_in_flight() == 0 && !model.pop_result(result), "reset drops bookkeeping");
  endtask

  task automatic check_unknown_propagation();
    uop_t u = blank_uop(8'h50, OP_MMA);
    bit known;
    row_data_t mask;

    model.reset();
    for (int r = 0; r < ROWS; r++) begin
      model.set_row(0, r, pattern_row(r));
      model.set_row(FIRST_C_TILE, r, '0);
    end
    for (int r = 0; r < ROWS - 1; r++) model.set_row(1, r, pattern_row(r + 1));
    u.fmt = FMT_INT8;
    u.a_tile = 0;
    u.b_tile = 1;
    model.issued(u);
    void'(model.get_row_mask(FIRST_C_TILE, 3, mask));
    check(mask[WORD_W*15+:WORD_W] == '0 && mask[WORD_W*15-1:0] == '1,
          "column 15 unknown when B row 15 is unknown");
  endtask

  initial begin
    string dir;
    model = new();
    if (!$value$plusargs("cases=%s", dir)) dir = "dv/tests/cases";
    repeat (2) @(posedge clk);

    check_reset_and_csrs();
    check_fflags_sticky();
    check_load_store();
    check_faults();
    check_unknown_propagation();
    @(posedge clk);

    run_case_file({dir, "/", CASE_FILE_NAMES[0]}, "INT8");
    run_case_file({dir, "/", CASE_FILE_NAMES[1]}, "INT4");
    run_case_file({dir, "/", CASE_FILE_NAMES[2]}, "E4M3");
    run_case_file({dir, "/", CASE_FILE_NAMES[3]}, "E5M2");

    $display("%0d checks, %0d failed", checks, failures);
    if (failures != 0 || checks == 0) begin
      $display("RESULT: FAIL tb_model %s", first_failure);
      $fatal(1);
    end
    $display("RESULT: PASS tb_model");
    $finish;
  end

endmodule
