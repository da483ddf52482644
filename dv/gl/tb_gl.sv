// Gate-level testbench: reset from unknown state and one INT8 tile multiply end to end.
`timescale 1ns / 1ps

module tb_gl;
  import mxu_pkg::*;

  parameter int ROWS = 4;  // array rows and columns of the netlist
  parameter int LATENCY = 6;  // LSU response delay in cycles
  parameter int RESET_CYCLES = 4;
  parameter int TIMEOUT_CYCLES = 2000;

  localparam int MEM_ROWS = 64;
  localparam int REGION_ROWS = 16;
  localparam logic [ADDR_W-1:0] MEM_BASE = 64'hFFFF_8000_0040_0000;
  localparam logic [ADDR_W-1:0] STRIDE = 64'd64;
  localparam int N_UOPS = 5;
  localparam int N_MEM_OPS = 4;

  // One 4 KiB window of memory in four regions of 16 rows: A, B, C and the stored C.
  localparam int REGION_A = 0;
  localparam int REGION_B = 1;
  localparam int REGION_C = 2;
  localparam int REGION_D = 3;

  logic clk;
  logic rst_n;

  logic uop_valid;
  logic uop_ready;
  uop_t uop;
  logic flush;
  logic issued_valid;
  id_t issued_id;
  logic done_valid;
  mem_done_t done;
  logic trap_valid;
  id_t trap_id;
  logic result_valid;
  result_t result;
  logic idle;
  logic mem_req_valid;
  logic mem_req_ready;
  mem_req_t mem_req;
  logic mem_rsp_valid;
  mem_rsp_t mem_rsp;
  logic mem_idle;

  mxu_top dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_scan_en      (1'b0),
      .i_uop_valid    (uop_valid),
      .o_uop_ready    (uop_ready),
      .i_uop          (uop),
      .i_flush        (flush),
      .o_issued_valid (issued_valid),
      .o_issued_id    (issued_id),
      .o_done_valid   (done_valid),
      .o_done         (done),
      .o_trap_valid   (trap_valid),
      .o_trap_id      (trap_id),
      .o_result_valid (result_valid),
      .o_result       (result),
      .o_idle         (idle),
      .o_mem_req_valid(mem_req_valid),
      .i_mem_req_ready(mem_req_ready),
      .o_mem_req      (mem_req),
      .i_mem_rsp_valid(mem_rsp_valid),
      .i_mem_rsp      (mem_rsp),
      .i_mem_idle     (mem_idle)
  );

  // The netlist has no parameters, so only the RTL build passes the size.
`ifdef GL_RTL
  defparam dut.ROWS = ROWS;
  defparam dut.COLS = ROWS;
`endif

  // CLOCK
  // The first rising edge is at 10 ns, so the first reset cycle can be sampled at 5 ns.
  initial begin
    clk = 1'b0;
    #10;
    forever begin
      clk = 1'b1;
      #5;
      clk = 1'b0;
      #5;
    end
  end

  // ERRORS
  int errors = 0;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR %0t: %s", $time, message);
    end
  endtask

  // VECTORS
  logic [ROW_W-1:0] case_a[16];
  logic [ROW_W-1:0] case_b[16];
  logic [ROW_W-1:0] case_c[16];
  logic [ROW_W-1:0] case_d[16];
  logic case_a_signed;
  logic case_b_signed;

  task automatic read_case(input string path, input string name);
    int fd;
    int found;
    int count;
    int row;
    int a_signed;
    int b_signed;
    string line;
    string key;
    string case_name;
    string fmt;
    logic [ROW_W-1:0] data;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("RESULT: FAIL cannot open %s", path);
      $fatal(1);
    end
    found = 0;
    count = 0;
    while (!$feof(fd) && count < 64) begin
      line = "";
      void'($fgets(line, fd));
      if (found == 0) begin
        if ($sscanf(line, "case %s %s %d %d", case_name, fmt, a_signed, b_signed) == 4 &&
            case_name == name) begin
          found = 1;
          case_a_signed = a_signed[0];
          case_b_signed = b_signed[0];
          if (fmt != "INT8") begin
            $display("RESULT: FAIL case %s is %s, not INT8", name, fmt);
            $fatal(1);
          end
        end
      end else if ($sscanf(line, "%s %d %h", key, row, data) == 3) begin
        if (key == "a") case_a[row] = data;
        else if (key == "b") case_b[row] = data;
        else if (key == "c") case_c[row] = data;
        else if (key == "d") case_d[row] = data;
        count++;
      end
    end
    $fclose(fd);
    if (count != 64) begin
      $display("RESULT: FAIL case %s not found or short in %s (%0d rows)", name, path, count);
      $fatal(1);
    end
  endtask

  // MEMORY
  logic [ROW_W-1:0] memory[MEM_ROWS];

  function automatic logic [ADDR_W-1:0] region_base(input int region);
    return MEM_BASE + ADDR_W'(region * REGION_ROWS * ROW_BYTES);
  endfunction

  function automatic int mem_index(input logic [ADDR_W-1:0] addr);
    logic [ADDR_W-1:0] offset;
    offset = addr - MEM_BASE;
    if ($isunknown(addr) || offset[5:0] != 0 || offset >= ADDR_W'(MEM_ROWS * ROW_BYTES)) begin
      return -1;
    end
    return int'(offset >> 6);
  endfunction

  // PROGRAM
  uop_t uops[N_UOPS];
  int sent;

  function automatic uop_t memory_uop(input id_t id, input op_e op, input tile_t tile,
                                      input int region);
    uop_t value;
    value        = '0;
    value.id     = id;
    value.op     = op;
    value.tile   = tile;
    value.row    = '0;
    value.base   = region_base(region);
    value.stride = STRIDE;
    return value;
  endfunction

  task automatic build_uops();
    uop_t mma;
    mma          = '0;
    mma.id       = 8'h44;
    mma.op       = OP_MMA;
    mma.fmt      = FMT_INT8;
    mma.a_signed = case_a_signed;
    mma.b_signed = case_b_signed;
    mma.c_tile   = 2'd0;
    mma.a_tile   = 3'd0;
    mma.b_tile   = 3'd1;
    uops[0]      = memory_uop(8'h11, OP_LOAD, 4'd0, REGION_A);
    uops[1]      = memory_uop(8'h22, OP_LOAD, 4'd1, REGION_B);
    uops[2]      = memory_uop(8'h33, OP_LOAD, TILE_C0, REGION_C);
    uops[3]      = mma;
    uops[4]      = memory_uop(8'h55, OP_STORE, TILE_C0, REGION_D);
  endtask

  // LSU MODEL
  // Fixed latency, one response a cycle, and ready low one cycle in five.
  logic [LATENCY-1:0] pipe_valid;
  mem_rsp_t pipe_rsp[LATENCY];
  int outstanding;
  int requests;
  int cycle;

  // REPORT TRACKING
  int issued;
  int done_count;
  logic [N_UOPS-1:0] done_seen;
  mem_req_t held_req;
  logic held_valid;

  task automatic check_known(input string phase);
    if ($isunknown(uop_ready)) fail({phase, ": o_uop_ready unknown"});
    if ($isunknown(issued_valid)) fail({phase, ": o_issued_valid unknown"});
    if ($isunknown(done_valid)) fail({phase, ": o_done_valid unknown"});
    if ($isunknown(trap_valid)) fail({phase, ": o_trap_valid unknown"});
    if ($isunknown(result_valid)) fail({phase, ": o_result_valid unknown"});
    if ($isunknown(mem_req_valid)) fail({phase, ": o_mem_req_valid unknown"});
    if ($isunknown(idle)) fail({phase, ": o_idle unknown"});
  endtask

  task automatic check_reset_outputs();
    if (uop_ready !== 1'b0) fail($sformatf("reset: o_uop_ready is %b", uop_ready));
    if (mem_req_valid !== 1'b0) fail($sformatf("reset: o_mem_req_valid is %b", mem_req_valid));
    if (issued_valid !== 1'b0) fail($sformatf("reset: o_issued_valid is %b", issued_valid));
    if (done_valid !== 1'b0) fail($sformatf("reset: o_done_valid is %b", done_valid));
    if (trap_valid !== 1'b0) fail($sformatf("reset: o_trap_valid is %b", trap_valid));
    if (result_valid !== 1'b0) fail($sformatf("reset: o_result_valid is %b", result_valid));
  endtask

  // Outputs are sampled at the falling edge, and the taken transfers happen at the next
  // rising edge. Inputs change 1 ns after the rising edge.
  task automatic sample_cycle();
    int index;
    uop_t expected;
    mem_rsp_t response;

    check_known("after reset");

    if (uop_valid && uop_ready && !flush) begin
      sent++;
    end

    if (issued_valid === 1'b1) begin
      expected = uops[issued < N_UOPS ? issued : 0];
      if (issued >= N_UOPS || issued_id !== expected.id) begin
        fail($sformatf("issue %0d has id %h", issued, issued_id));
      end
      issued++;
    end

    if (trap_valid === 1'b1) begin
      fail($sformatf("trap with id %h", trap_id));
    end

    if (result_valid === 1'b1) begin
      fail($sformatf("result with id %h, no READC or CSRR was sent", result.id));
    end

    if (done_valid === 1'b1) begin
      index = -1;
      for (int i = 0; i < N_UOPS; i++) begin
        expected = uops[i];
        if ((expected.op == OP_LOAD || expected.op == OP_STORE) && expected.id === done.id) begin
          index = i;
        end
      end
      if (index < 0 || done_seen[index]) begin
        fail($sformatf("unexpected done report for id %h", done.id));
      end else begin
        done_seen[index] = 1'b1;
        done_count++;
      end
      if (done.fault !== 1'b0 || done.row !== '0 || done.cause !== '0) begin
        fail($sformatf("done report for id %h has fault %b row %0d cause %0d", done.id,
                       done.fault, done.row, done.cause));
      end
    end

    // A request held against ready low must not change.
    if (held_valid && (mem_req_valid !== 1'b1 || mem_req !== held_req)) begin
      fail("request changed or dropped before it was taken");
    end
    held_valid = mem_req_valid === 1'b1 && !mem_req_ready;
    held_req   = mem_req;

    if (mem_req_valid === 1'b1 && mem_req_ready) begin
      index = mem_index(mem_req.addr);
      if (index < 0) begin
        fail($sformatf("request to address %h outside the test window", mem_req.addr));
      end else if (mem_req.write) begin
        memory[index] = mem_req.data;
      end
      if (pipe_valid[0]) begin
        fail("request while the LSU model pipe is full");
      end
      response      = '0;
      response.tag  = mem_req.tag;
      response.data = (index < 0 || mem_req.write) ? 'x : memory[index];
      pipe_valid[0] = 1'b1;
      pipe_rsp[0]   = response;
      outstanding++;
      requests++;
    end
  endtask

  task automatic drive_cycle();
    // LSU: shift the pipe and present the oldest entry
    mem_rsp_valid = pipe_valid[LATENCY-1];
    mem_rsp       = pipe_valid[LATENCY-1] ? pipe_rsp[LATENCY-1] : 'x;
    if (pipe_valid[LATENCY-1]) outstanding--;
    for (int i = LATENCY - 1; i > 0; i--) begin
      pipe_valid[i] = pipe_valid[i-1];
      pipe_rsp[i]   = pipe_rsp[i-1];
    end
    pipe_valid[0] = 1'b0;
    mem_idle      = outstanding == 0;
    mem_req_ready = (cycle % 5) != 4;

    // Core: offer the next micro-op, data unknown while nothing is offered
    uop_valid     = sent < N_UOPS;
    uop           = sent < N_UOPS ? uops[sent] : 'x;
    cycle++;
  endtask

  task automatic run_cycle();
    @(negedge clk);
    sample_cycle();
    @(posedge clk);
    #1;
    drive_cycle();
  endtask

  // MAIN
  string cases_path;
  string case_name;

  initial begin
    if (!$value$plusargs("cases=%s", cases_path)) cases_path = "dv/tests/cases/mma_int8.txt";
    if (!$value$plusargs("case=%s", case_name)) case_name = "int8_booth_edges_su";
    read_case(cases_path, case_name);
    build_uops();
    $display("gl: ROWS=COLS=%0d case %s a_signed %b b_signed %b", ROWS, case_name,
             case_a_signed, case_b_signed);

    // MEMORY IMAGE
    for (int i = 0; i < MEM_ROWS; i++) memory[i] = 'x;
    for (int r = 0; r < ROWS; r++) begin
      memory[REGION_A*REGION_ROWS+r] = case_a[r];
      memory[REGION_B*REGION_ROWS+r] = case_b[r];
      memory[REGION_C*REGION_ROWS+r] = case_c[r];
    end

    // RESET
    // Only the inputs are driven. Every flop and RAM word of the netlist starts unknown.
    rst_n         = 1'b0;
    flush         = 1'b0;
    uop_valid     = 1'b0;
    uop           = 'x;
    mem_req_ready = 1'b1;
    mem_rsp_valid = 1'b0;
    mem_rsp       = 'x;
    mem_idle      = 1'b1;
    pipe_valid    = '0;
    outstanding   = 0;
    requests      = 0;
    cycle         = 0;
    sent          = 0;
    issued        = 0;
    done_count    = 0;
    done_seen     = '0;
    held_valid    = 1'b0;

    #5;
    for (int i = 0; i < RESET_CYCLES; i++) begin
      if (i > 0) @(negedge clk);
      check_reset_outputs();
      @(posedge clk);
    end
    #1;
    rst_n = 1'b1;
    drive_cycle();

    // TRAFFIC
    while (!(done_count == N_MEM_OPS && idle === 1'b1 && outstanding == 0) &&
           cycle < TIMEOUT_CYCLES) begin
      run_cycle();
    end
    if (cycle >= TIMEOUT_CYCLES) begin
      fail($sformatf("timeout: %0d of %0d ops sent, %0d issued, %0d of %0d done", sent, N_UOPS,
                     issued, done_count, N_MEM_OPS));
    end else begin
      $display("gl: every op done and the unit idle %0d cycles after reset", cycle);
    end

    // A few idle cycles after the work, still checked for unknown outputs
    repeat (8) begin
      run_cycle();
    end

    // STORED C
    // A build of ROWS x ROWS holds the top-left corner of C, so the first ROWS words of
    // the first ROWS rows are compared.
    if (issued != N_UOPS) fail($sformatf("%0d of %0d ops issued", issued, N_UOPS));
    if (requests != N_MEM_OPS * ROWS) begin
      fail($sformatf("%0d requests, expected one for each of %0d rows of %0d ops", requests, ROWS,
                     N_MEM_OPS));
    end
    for (int r = 0; r < ROWS; r++) begin
      for (int j = 0; j < ROWS; j++) begin
        logic [WORD_W-1:0] seen;
        logic [WORD_W-1:0] expected;
        seen     = memory[REGION_D*REGION_ROWS+r][j*WORD_W+:WORD_W];
        expected = case_d[r][j*WORD_W+:WORD_W];
        if (seen !== expected) begin
          fail($sformatf("C[%0d][%0d] stored %h, expected %h", r, j, seen, expected));
        end
      end
    end

    if (errors == 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $display("RESULT: FAIL %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
