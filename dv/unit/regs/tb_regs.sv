// Checks the software register header against the package and the reset values of mxu_csr.
module tb_regs;
  import mxu_pkg::*, mxu_version_pkg::*;

  import "DPI-C" function int mxu_header_value(
    input string name,
    output int unsigned value
  );
  import "DPI-C" function int mxu_header_count();

  localparam int WATCHDOG_CYCLES = 1000;

  logic       clk;
  logic       rst_n;
  csr_cmd_t   csr_cmd;
  csr_data_t  rdata;
  fflags_t    fflags_set;
  fault_rec_t fault_rec;
  status_t    status;
  logic       gate_en;
  int         errors;
  int         checked;
  bit         compared   [string];
  int         cycles;

  mxu_csr u_csr (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_csr_cmd   (csr_cmd),
      .o_rdata     (rdata),
      .i_fflags_set(fflags_set),
      .i_trap      (1'b0),
      .i_fault_rec (fault_rec),
      .i_status    (status),
      .o_gate_en   (gate_en)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("RESULT: FAIL tb_regs watchdog");
      $fatal(1, "watchdog");
    end
  end

  function automatic int unsigned header(string name);
    int unsigned value;
    compared[name] = 1'b1;
    if (mxu_header_value(name, value) == 0) begin
      $display("error: header has no %s", name);
      errors++;
      return 32'hDEAD_BEEF;
    end
    return value;
  endfunction

  function automatic void expect_equal(string name, int unsigned want);
    int unsigned got;
    got = header(name);
    checked++;
    if (got != want) begin
      $display("error: %s header 0x%08x package 0x%08x", name, got, want);
      errors++;
    end
  endfunction

  function automatic int unsigned field_mask(int lsb, int width);
    return ((64'd1 << width) - 1) << lsb;
  endfunction

  task automatic read_csr(input csr_addr_t addr, output csr_data_t value);
    @(negedge clk);
    csr_cmd = '0;
    csr_cmd.valid = 1'b1;
    csr_cmd.addr = addr;
    @(negedge clk);
    csr_cmd = '0;
    value   = rdata;
  endtask

  task automatic expect_reset(string name, csr_addr_t addr);
    csr_data_t value;
    read_csr(addr, value);
    checked++;
    if (value != header(name)) begin
      $display("error: %s reads 0x%08x after reset, header 0x%08x", name, value, header(name));
      errors++;
    end
  endtask

  initial begin
    errors = 0;
    checked = 0;
    cycles = 0;
    csr_cmd = '0;
    fflags_set = '0;
    fault_rec = '0;
    status = '0;

    // PACKAGE AGAINST HEADER
    expect_equal("CSR_ID", CSR_ID);
    expect_equal("CSR_CFG", CSR_CFG);
    expect_equal("CSR_FFLAGS", CSR_FFLAGS);
    expect_equal("CSR_RESTART", CSR_RESTART);
    expect_equal("CSR_FAULT_INFO", CSR_FAULT_INFO);
    expect_equal("CSR_STATUS", CSR_STATUS);
    expect_equal("ID_VERSION_SHIFT", ID_VERSION_LSB);
    expect_equal("ID_VERSION_MASK", field_mask(ID_VERSION_LSB, 8));
    expect_equal("ID_ROWS_SHIFT", ID_ROWS_LSB);
    expect_equal("ID_ROWS_MASK", field_mask(ID_ROWS_LSB, 8));
    expect_equal("ID_COLS_SHIFT", ID_COLS_LSB);
    expect_equal("ID_COLS_MASK", field_mask(ID_COLS_LSB, 8));
    expect_equal("ID_LANES_SHIFT", ID_LANES_LSB);
    expect_equal("ID_LANES_MASK", field_mask(ID_LANES_LSB, 8));
    expect_equal("ID_VERSION", ID_VERSION);
    expect_equal("CFG_GATE_EN", field_mask(CFG_GATE_BIT, 1));
    expect_equal("FFLAGS_NX", field_mask(FFLAGS_NX_BIT, 1));
    expect_equal("FFLAGS_OF", field_mask(FFLAGS_OF_BIT, 1));
    expect_equal("FFLAGS_NV", field_mask(FFLAGS_NV_BIT, 1));
    expect_equal("FFLAGS_MASK", field_mask(0, FFLAGS_W));
    expect_equal("RESTART_ROW_MASK", field_mask(0, ROW_IDX_W));
    expect_equal("FAULT_INFO_ID_SHIFT", FAULT_ID_LSB);
    expect_equal("FAULT_INFO_ID_MASK", field_mask(FAULT_ID_LSB, ID_W));
    expect_equal("FAULT_INFO_TILE_SHIFT", FAULT_TILE_LSB);
    expect_equal("FAULT_INFO_TILE_MASK", field_mask(FAULT_TILE_LSB, TILE_W));
    expect_equal("FAULT_INFO_WRITE", field_mask(FAULT_WRITE_BIT, 1));
    expect_equal("FAULT_INFO_VALID", field_mask(FAULT_VALID_BIT, 1));
    expect_equal("FAULT_INFO_CAUSE_SHIFT", FAULT_CAUSE_LSB);
    expect_equal("FAULT_INFO_CAUSE_MASK", field_mask(FAULT_CAUSE_LSB, CAUSE_W));
    expect_equal("STATUS_COUNT_SHIFT", STATUS_COUNT_LSB);
    expect_equal("STATUS_COUNT_MASK", field_mask(STATUS_COUNT_LSB, $bits(status.queue_count)));
    expect_equal("STATUS_BUSY", field_mask(STATUS_BUSY_BIT, 1));
    expect_equal("STATUS_FREEZE", field_mask(STATUS_FREEZE_BIT, 1));
    expect_equal("ID_FULL_SIZE",
                 (ID_VERSION << ID_VERSION_LSB) | (ROWS << ID_ROWS_LSB) |
                 (COLS << ID_COLS_LSB) | (LANES << ID_LANES_LSB));

    // RESET VALUES READ FROM THE BLOCK
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    expect_reset("ID_FULL_SIZE", CSR_ID);
    expect_reset("CFG_RESET", CSR_CFG);
    expect_reset("FFLAGS_RESET", CSR_FFLAGS);
    expect_reset("RESTART_RESET", CSR_RESTART);
    expect_reset("FAULT_INFO_RESET", CSR_FAULT_INFO);
    expect_reset("STATUS_RESET", CSR_STATUS);

    // Every header entry must have been compared above.
    if (compared.num() != mxu_header_count()) begin
      $display("error: %0d header entries, %0d compared", mxu_header_count(), compared.num());
      errors++;
    end

    if (errors == 0) begin
      $display("RESULT: PASS tb_regs (%0d values)", checked);
      $finish;
    end else begin
      $display("RESULT: FAIL tb_regs %0d mismatches", errors);
      $fatal(1, "mismatch");
    end
  end

endmodule
