// Unit testbench of the engine registers against a register model and the C register header.
module tb_att_csr;
  import mxu_att_pkg::*;
  import mxu_att_spec_pkg::*;

  import "DPI-C" function int mxu_att_header_value(
    input string name,
    output int unsigned value
  );
  import "DPI-C" function int mxu_att_header_count();

  localparam longint WATCHDOG_CYCLES = 68000000;
  localparam int RANDOM_CYCLES = 60000;
  localparam int KV_CARRY_START = (1 << 26) - 8;  // KV_BYTES_LO wraps after 2^26 rows
  localparam int KV_CARRY_ROWS = 16;
  localparam int N_STATUS = 4;
  localparam int N_REGS = 11;
  localparam logic [REG_ADDR_W-1:0] REG_ADDRS[N_REGS] = '{
      ID_OFFSET,
      CAPS_OFFSET,
      CTRL_OFFSET,
      STATUS_OFFSET,
      BUSY_CYCLES_OFFSET,
      KV_BYTES_LO_OFFSET,
      KV_BYTES_HI_OFFSET,
      CMD_OK_OFFSET,
      CMD_ERROR_OFFSET,
      CMD_FAULT_OFFSET,
      CMD_ABORTED_OFFSET
  };

  // CLOCK AND DUT PORTS
  logic                       clk;
  logic                       rst_n;
  logic                       reg_valid;
  logic                       reg_ready;
  logic                       reg_write;
  logic      [REG_ADDR_W-1:0] reg_addr;
  logic      [     REG_W-1:0] reg_wdata;
  logic                       reg_rvalid;
  logic      [     REG_W-1:0] reg_rdata;
  logic                       done_valid;
  att_done_t                  done;
  logic                       kv_issue;
  logic                       idle;
  logic                       aborting;
  logic      [           2:0] queue_count;
  logic                       gate_en;

  initial clk = 1'b0;
  always #5 clk = !clk;

  mxu_att_csr u_csr (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_reg_valid  (reg_valid),
      .o_reg_ready  (reg_ready),
      .i_reg_write  (reg_write),
      .i_reg_addr   (reg_addr),
      .i_reg_wdata  (reg_wdata),
      .o_reg_rvalid (reg_rvalid),
      .o_reg_rdata  (reg_rdata),
      .i_done_valid (done_valid),
      .i_done       (done),
      .i_kv_issue   (kv_issue),
      .i_idle       (idle),
      .i_aborting   (aborting),
      .i_queue_count(queue_count),
      .o_gate_en    (gate_en)
  );

  // REGISTER MODEL
  bit              model_gate_en;
  int unsigned     model_busy;
  longint unsigned model_kv_bytes;
  int unsigned     model_cmd         [N_STATUS];
  bit              read_pending;
  int unsigned     read_expected;

  // KNOBS
  bit              random_traffic;
  int              request_rate;
  int              write_share;
  int              event_rate;
  int              reset_rate;

  int              errors;
  int              checked;
  int              reads_checked;
  int              clears_with_event;
  int              resets_mid;
  longint          cycle;
  bit              compared          [string];

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("error at cycle %0d: %s", cycle, what);
  endfunction

  // HEADER AGAINST THE INTERFACE
  function automatic int unsigned header(string name);
    int unsigned value;
    compared[name] = 1'b1;
    if (mxu_att_header_value(name, value) == 0) begin
      fail($sformatf("header has no %s", name));
      return 32'hDEAD_BEEF;
    end
    return value;
  endfunction

  function automatic void expect_header(string name, longint unsigned want);
    int unsigned got;
    got = header(name);
    checked++;
    if (64'(got) != want) fail($sformatf("%s header 0x%08x, interface 0x%08x", name, got, want));
  endfunction

  function automatic int unsigned lowest_bit(longint unsigned mask);
    for (int i = 0; i < 64; i++) begin
      if (mask[i]) return i;
    end
    return 0;
  endfunction

  function automatic int unsigned desc_offset(descriptor_t field_ones);
    for (int i = 0; i < $bits(descriptor_t); i++) begin
      if (field_ones[i]) return i / 8;
    end
    return 0;
  endfunction

  // Figures of every width are compared as header values.
  /* verilator lint_off WIDTHEXPAND */
  task automatic check_header();
    descriptor_t        d;
    descriptor_config_t c;
    int unsigned        caps;

    expect_header("REG_ID", ID_OFFSET);
    expect_header("REG_CAPS", CAPS_OFFSET);
    expect_header("REG_CTRL", CTRL_OFFSET);
    expect_header("REG_STATUS", STATUS_OFFSET);
    expect_header("REG_BUSY_CYCLES", BUSY_CYCLES_OFFSET);
    expect_header("REG_KV_BYTES_LO", KV_BYTES_LO_OFFSET);
    expect_header("REG_KV_BYTES_HI", KV_BYTES_HI_OFFSET);
    expect_header("REG_CMD_OK", CMD_OK_OFFSET);
    expect_header("REG_CMD_ERROR", CMD_ERROR_OFFSET);
    expect_header("REG_CMD_FAULT", CMD_FAULT_OFFSET);
    expect_header("REG_CMD_ABORTED", CMD_ABORTED_OFFSET);

    // ID
    expect_header("ID_VERSION", ID_VERSION);
    expect_header("ID_TAG", ID_TAG);
    expect_header("ID_RESET", ID_RESET);
    expect_header("ID_VERSION_MASK", 32'h0000_00FF);
    expect_header("ID_VERSION_SHIFT", 0);
    expect_header("ID_TAG_MASK", 32'hFFFF_0000);
    expect_header("ID_TAG_SHIFT", 16);
    if (((ID_RESET & header("ID_TAG_MASK")) >> header("ID_TAG_SHIFT")) != 32'(ID_TAG))
      fail("ID tag field");

    // CAPS, each field read back from the reset value
    caps = CAPS_RESET;
    expect_header("CAPS_RESET", caps);
    expect_header("CAPS_G_MAX_SHIFT", lowest_bit(header("CAPS_G_MAX_MASK")));
    expect_header("CAPS_PAGES_SHIFT", lowest_bit(header("CAPS_PAGES_MASK")));
    expect_header("CAPS_QUEUE_SHIFT", lowest_bit(header("CAPS_QUEUE_MASK")));
    expect_header("CAPS_G_MAX_MASK", 32'h0000_000F);
    expect_header("CAPS_PAGES_MASK", 32'h0000_7C00);
    expect_header("CAPS_QUEUE_MASK", 32'h000F_0000);
    if (((caps & header("CAPS_G_MAX_MASK")) >> header("CAPS_G_MAX_SHIFT")) != LARGEST_G)
      fail("CAPS G");
    if (((caps & header("CAPS_QUEUE_MASK")) >> header("CAPS_QUEUE_SHIFT")) != QUEUE_DEPTH)
      fail("CAPS queue depth");
    if ((caps & header("CAPS_PAGES_MASK")) != header("CAPS_PAGES_MASK")) fail("CAPS page sizes");
    expect_header("CAPS_D64", 32'h0000_0010);
    expect_header("CAPS_D128", 32'h0000_0020);
    expect_header("CAPS_E4M3", 32'h0000_0040);
    expect_header("CAPS_E5M2", 32'h0000_0080);
    expect_header("CAPS_OUT_FP32", 32'h0000_0100);
    expect_header("CAPS_OUT_BF16", 32'h0000_0200);
    if ((header(
            "CAPS_G_MAX_MASK"
        ) | header(
            "CAPS_D64"
        ) | header(
            "CAPS_D128"
        ) | header(
            "CAPS_E4M3"
        ) | header(
            "CAPS_E5M2"
        ) | header(
            "CAPS_OUT_FP32"
        ) | header(
            "CAPS_OUT_BF16"
        ) | header(
            "CAPS_PAGES_MASK"
        ) | header(
            "CAPS_QUEUE_MASK"
        )) != 32'h000F_7FFF)
      fail("CAPS fields overlap or leave gaps");

    // CTRL, STATUS, COUNTERS
    expect_header("CTRL_GATE_EN", 32'd1 << GATE_EN_BIT);
    expect_header("CTRL_RESET", 0);
    expect_header("STATUS_BUSY", 32'd1 << BUSY_BIT);
    expect_header("STATUS_ABORTING", 32'd1 << ABORTING_BIT);
    expect_header("STATUS_QUEUE_SHIFT", QUEUE_COUNT_LSB);
    expect_header("STATUS_QUEUE_MASK", 32'd7 << QUEUE_COUNT_LSB);
    expect_header("STATUS_RESET", 0);
    expect_header("COUNTER_RESET", 0);
    expect_header("KV_BYTES_PER_ROW", ROW_BYTES);

    // REPORT CODES
    expect_header("STATUS_OK", DONE_OK);
    expect_header("STATUS_ERROR", DONE_ERROR);
    expect_header("STATUS_FAULT", DONE_FAULT);
    expect_header("STATUS_ABORTED", DONE_ABORTED);
    expect_header("CAUSE_NONE", ERROR_NONE);
    expect_header("CAUSE_DESC_ALIGN", ERROR_DESC_ALIGN);
    expect_header("CAUSE_G", ERROR_G);
    expect_header("CAUSE_D", ERROR_D);
    expect_header("CAUSE_FORMAT", ERROR_FORMAT);
    expect_header("CAUSE_PAGE", ERROR_PAGE);
    expect_header("CAUSE_SHIFT", ERROR_SHIFT);
    expect_header("CAUSE_RANGE", ERROR_RANGE);
    expect_header("CAUSE_ALIGN", ERROR_ALIGN);
    expect_header("CAUSE_STRIDE", ERROR_STRIDE);
    expect_header("CAUSE_RESERVED", ERROR_RESERVED);
    expect_header("CAUSE_SCORE_SCALE", ERROR_SCORE_SCALE);
    expect_header("CAUSE_OUT_SCALE", ERROR_OUT_SCALE);
    expect_header("STREAM_DESC", READ_DESC);
    expect_header("STREAM_Q", READ_Q);
    expect_header("STREAM_BT", READ_BT);
    expect_header("STREAM_K", READ_K);
    expect_header("STREAM_V", READ_V);
    expect_header("STREAM_O", WRITE_O);
    expect_header("FLAG_INVALID", 32'd1 << INVALID_BIT);
    expect_header("FLAG_RANGE", 32'd1 << RANGE_BIT);
    expect_header("FLAG_OVERFLOW", 32'd1 << OVERFLOW_BIT);

    // DESCRIPTOR LAYOUT
    expect_header("DESC_BYTES", $bits(descriptor_t) / 8);
    d = '0;
    d.q_addr = '1;
    expect_header("DESC_Q_ADDR", desc_offset(d));
    d = '0;
    d.o_addr = '1;
    expect_header("DESC_O_ADDR", desc_offset(d));
    d = '0;
    d.bt_addr = '1;
    expect_header("DESC_BT_ADDR", desc_offset(d));
    d = '0;
    d.k_base = '1;
    expect_header("DESC_K_BASE", desc_offset(d));
    d = '0;
    d.v_base = '1;
    expect_header("DESC_V_BASE", desc_offset(d));
    d = '0;
    d.start_token = '1;
    expect_header("DESC_START", desc_offset(d));
    d = '0;
    d.end_token = '1;
    expect_header("DESC_END", desc_offset(d));
    d = '0;
    d.token_stride = '1;
    expect_header("DESC_TOKEN_STRIDE", desc_offset(d));
    d = '0;
    d.score_scale = '1;
    expect_header("DESC_SCORE_SCALE", desc_offset(d));
    d = '0;
    d.out_scale = '1;
    expect_header("DESC_OUT_SCALE", desc_offset(d));
    d = '0;
    d.cfg = '1;
    expect_header("DESC_CONFIG", desc_offset(d));

    // CONFIG WORD
    c   = '0;
    c.g = '1;
    expect_header("CFG_G_MASK", 32'(c));
    expect_header("CFG_G_SHIFT", lowest_bit(32'(c)));
    c = '0;
    c.d_code = '1;
    expect_header("CFG_D_MASK", 32'(c));
    expect_header("CFG_D_SHIFT", lowest_bit(32'(c)));
    c = '0;
    c.q_fmt = '1;
    expect_header("CFG_Q_FMT_MASK", 32'(c));
    expect_header("CFG_Q_FMT_SHIFT", lowest_bit(32'(c)));
    c = '0;
    c.k_fmt = '1;
    expect_header("CFG_K_FMT_MASK", 32'(c));
    expect_header("CFG_K_FMT_SHIFT", lowest_bit(32'(c)));
    c = '0;
    c.v_fmt = '1;
    expect_header("CFG_V_FMT_MASK", 32'(c));
    expect_header("CFG_V_FMT_SHIFT", lowest_bit(32'(c)));
    c = '0;
    c.out_bf16 = '1;
    expect_header("CFG_OUT_BF16", 32'(c));
    c = '0;
    c.page_code = '1;
    expect_header("CFG_PAGE_CODE_MASK", 32'(c));
    expect_header("CFG_PAGE_CODE_SHIFT", lowest_bit(32'(c)));
    c = '0;
    c.page_shift = '1;
    expect_header("CFG_PAGE_SHIFT_MASK", 32'(c));
    expect_header("CFG_PAGE_SHIFT_SHIFT", lowest_bit(32'(c)));
    c = '0;
    c.fence = '1;
    expect_header("CFG_FENCE", 32'(c));
    c = '0;
    c.reserved = '1;
    expect_header("CFG_RESERVED_MASK", 32'(c));
    expect_header("G_MAX", LARGEST_G);
    expect_header("D_64", D64_CODE);
    expect_header("D_128", D128_CODE);
    expect_header("FMT_E4M3", E4M3_CODE);
    expect_header("FMT_E5M2", E5M2_CODE);
    expect_header("PAGE_CODE_MAX", LARGEST_PAGE_CODE);
    expect_header("PAGE_SHIFT_MIN", SMALLEST_PAGE_SHIFT);

    if (compared.num() != mxu_att_header_count()) begin
      fail($sformatf("%0d header entries, %0d compared", mxu_att_header_count(), compared.num()));
    end
  endtask
  /* verilator lint_on WIDTHEXPAND */

  // MODEL READ
  function automatic int unsigned model_read(logic [REG_ADDR_W-1:0] word);
    int unsigned value;
    value = 0;
    case (word)
      ID_OFFSET:          value = ID_RESET;
      CAPS_OFFSET:        value = CAPS_RESET;
      CTRL_OFFSET:        value = 32'(model_gate_en) << GATE_EN_BIT;
      STATUS_OFFSET: begin
        value = (32'(queue_count) << QUEUE_COUNT_LSB) | (32'(aborting) << ABORTING_BIT) |
            (32'(!idle) << BUSY_BIT);
      end
      BUSY_CYCLES_OFFSET: value = model_busy;
      KV_BYTES_LO_OFFSET: value = model_kv_bytes[31:0];
      KV_BYTES_HI_OFFSET: value = model_kv_bytes[63:32];
      CMD_OK_OFFSET:      value = model_cmd[0];
      CMD_ERROR_OFFSET:   value = model_cmd[1];
      CMD_FAULT_OFFSET:   value = model_cmd[2];
      CMD_ABORTED_OFFSET: value = model_cmd[3];
      default:            value = 0;
    endcase
    return value;
  endfunction

  function automatic void model_reset();
    model_gate_en  = 0;
    model_busy     = 0;
    model_kv_bytes = 0;
    for (int s = 0; s < N_STATUS; s++) model_cmd[s] = 0;
    read_pending = 0;
  endfunction

  // CYCLE
  task automatic step();
    logic [REG_ADDR_W-1:0] word;
    bit                    cleared;
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("RESULT: FAIL tb_att_csr watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
    if (!rst_n) begin
      if (reg_ready || reg_rvalid) fail("register port active during reset");
      model_reset();
    end else begin
      if (!reg_ready) fail("register port not ready");
      if (reg_rvalid != read_pending)
        fail($sformatf("read valid %0d, want %0d", reg_rvalid, read_pending));
      if (reg_rvalid && read_pending) begin
        reads_checked++;
        if (reg_rdata != read_expected) begin
          fail($sformatf("read 0x%08x, want 0x%08x", reg_rdata, read_expected));
        end
      end
      if (gate_en != model_gate_en) fail("gate enable");
      read_pending = 0;

      // A read returns the value before this cycle's events.
      word    = {reg_addr[REG_ADDR_W-1:2], 2'b00};
      cleared = 0;
      if (reg_valid && !reg_write) begin
        read_pending  = 1;
        read_expected = model_read(word);
      end
      if (reg_valid && reg_write) begin
        cleared = 1;
        case (word)
          CTRL_OFFSET:        model_gate_en = reg_wdata[GATE_EN_BIT];
          BUSY_CYCLES_OFFSET: model_busy = 0;
          KV_BYTES_LO_OFFSET: model_kv_bytes[31:0] = 0;
          KV_BYTES_HI_OFFSET: model_kv_bytes[63:32] = 0;
          CMD_OK_OFFSET:      model_cmd[0] = 0;
          CMD_ERROR_OFFSET:   model_cmd[1] = 0;
          CMD_FAULT_OFFSET:   model_cmd[2] = 0;
          CMD_ABORTED_OFFSET: model_cmd[3] = 0;
          default:            cleared = 0;
        endcase
      end
      if (cleared && (kv_issue || done_valid || !idle)) clears_with_event++;
      if (!idle) model_busy++;
      if (kv_issue) model_kv_bytes += 64;
      if (done_valid) model_cmd[done.status]++;
    end
    drive_next();
  endtask

  task automatic drive_next();
    att_done_t next_done;
    if (random_traffic) begin
      reg_valid <= $urandom_range(99, 0) < request_rate;
      reg_write <= $urandom_range(99, 0) < write_share;
      reg_addr <= $urandom_range(
          3, 0
      ) == 0 ? REG_ADDR_W'($urandom) : REG_ADDRS[$urandom_range(
          N_REGS-1, 0
      )] | REG_ADDR_W'($urandom_range(
          3, 0
      ));
      reg_wdata <= $urandom;
      next_done = att_done_t'({$urandom, $urandom, $urandom, $urandom});
      done_valid  <= $urandom_range(99, 0) < event_rate;
      done        <= next_done;
      kv_issue    <= $urandom_range(99, 0) < event_rate;
      idle        <= $urandom_range(99, 0) >= event_rate;
      aborting    <= $urandom_range(1, 0) == 1;
      queue_count <= 3'($urandom_range(4, 0));
    end
    if (reset_rate > 0 && $urandom_range(9999, 0) < reset_rate) begin
      rst_n <= 1'b0;
      resets_mid++;
    end else begin
      rst_n <= 1'b1;
    end
  endtask

  initial begin
    rst_n       = 1'b0;
    reg_valid   = 1'b0;
    reg_write   = 1'b0;
    reg_addr    = '0;
    reg_wdata   = '0;
    done_valid  = 1'b0;
    done        = '0;
    kv_issue    = 1'b0;
    idle        = 1'b1;
    aborting    = 1'b0;
    queue_count = '0;
    forever begin
      @(posedge clk);
      step();
    end
  end

  // Read one register from the sequence, at the negative edge between model steps.
  task automatic read_reg(input logic [REG_ADDR_W-1:0] addr, output logic [REG_W-1:0] value);
    @(negedge clk);
    reg_valid = 1'b1;
    reg_write = 1'b0;
    reg_addr  = addr;
    @(negedge clk);
    reg_valid = 1'b0;
    value     = reg_rdata;
  endtask

  task automatic write_reg(input logic [REG_ADDR_W-1:0] addr);
    @(negedge clk);
    reg_valid = 1'b1;
    reg_write = 1'b1;
    reg_addr  = addr;
    reg_wdata = $urandom;
    @(negedge clk);
    reg_valid = 1'b0;
    reg_write = 1'b0;
  endtask

  task automatic expect_reset(logic [REG_ADDR_W-1:0] addr, logic [REG_W-1:0] want);
    logic [REG_W-1:0] value;
    read_reg(addr, value);
    checked++;
    if (value != want) begin
      fail($sformatf("register 0x%02x reads 0x%08x after reset, the interface gives 0x%08x", addr,
                     value, want));
    end
  endtask

  // SEQUENCE
  initial begin
    logic [REG_W-1:0] hi_value;
    logic [REG_W-1:0] lo_value;
    errors         = 0;
    cycle          = 0;
    random_traffic = 0;
    request_rate   = 60;
    write_share    = 30;
    event_rate     = 40;
    reset_rate     = 0;
    model_reset();
    check_header();

    // Reset values
    repeat (4) @(posedge clk);
    expect_reset(ID_OFFSET, ID_RESET);
    expect_reset(CAPS_OFFSET, CAPS_RESET);
    expect_reset(CTRL_OFFSET, '0);
    expect_reset(STATUS_OFFSET, '0);
    expect_reset(BUSY_CYCLES_OFFSET, '0);
    expect_reset(KV_BYTES_LO_OFFSET, '0);
    expect_reset(KV_BYTES_HI_OFFSET, '0);
    expect_reset(CMD_OK_OFFSET, '0);
    expect_reset(CMD_ERROR_OFFSET, '0);
    expect_reset(CMD_FAULT_OFFSET, '0);
    expect_reset(CMD_ABORTED_OFFSET, '0);

    // Random requests and events against the model
    random_traffic = 1;
    repeat (RANDOM_CYCLES / 2) @(posedge clk);
    write_share = 5;
    event_rate  = 90;
    repeat (RANDOM_CYCLES / 4) @(posedge clk);
    reset_rate  = 30;
    write_share = 30;
    event_rate  = 50;
    repeat (RANDOM_CYCLES / 4) @(posedge clk);
    reset_rate = 0;

    // Carry from KV_BYTES_LO into KV_BYTES_HI, one K or V row a cycle
    // The row count is placed just below the wrap of KV_BYTES_LO by a deposit into the unit,
    // because counting up to it takes 2^26 cycles.
    random_traffic = 0;
    @(posedge clk);
    reg_valid  <= 1'b0;
    done_valid <= 1'b0;
    @(negedge clk);
    $assertoff(0, u_csr);
    u_csr.kv_rows_r = KV_CARRY_START;
    model_kv_bytes = longint'(KV_CARRY_START) * 64;
    @(posedge clk);
    @(negedge clk);
    $asserton(0, u_csr);
    @(posedge clk);
    kv_issue <= 1'b1;
    idle     <= 1'b0;
    repeat (KV_CARRY_ROWS) @(posedge clk);
    kv_issue <= 1'b0;
    idle     <= 1'b1;
    @(posedge clk);
    if (model_kv_bytes[63:32] == 0) fail("KV byte count never carried");
    read_reg(KV_BYTES_HI_OFFSET, hi_value);
    read_reg(KV_BYTES_LO_OFFSET, lo_value);
    if ({hi_value, lo_value} != model_kv_bytes) fail("KV byte count after the carry");

    // Each half clears alone
    write_reg(KV_BYTES_LO_OFFSET);
    read_reg(KV_BYTES_HI_OFFSET, hi_value);
    if (hi_value != 1) fail("KV_BYTES_HI changed by a write of KV_BYTES_LO");
    @(negedge clk);
    kv_issue = 1'b1;
    @(negedge clk);
    kv_issue = 1'b0;
    write_reg(KV_BYTES_HI_OFFSET);
    read_reg(KV_BYTES_LO_OFFSET, lo_value);
    if (lo_value != 64) fail("KV_BYTES_LO changed by a write of KV_BYTES_HI");
    random_traffic = 0;
    repeat (4) @(posedge clk);

    if (reads_checked < 1000) fail("too few reads checked");
    if (clears_with_event == 0) fail("no clear met an event");
    if (resets_mid == 0) fail("no reset in traffic");
    $display("tb_att_csr: %0d header values, %0d reads, %0d clears with an event, %0d resets",
             checked, reads_checked, clears_with_event, resets_mid);
    if (errors == 0) begin
      $display("RESULT: PASS tb_att_csr");
      $finish;
    end else begin
      $display("RESULT: FAIL tb_att_csr %0d errors", errors);
      $fatal(1, "errors");
    end
  end

endmodule
