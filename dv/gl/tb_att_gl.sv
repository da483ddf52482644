// Gate-level testbench of the attention engine: reset from unknown state and one command.
`timescale 1ns / 1ps

module tb_att_gl;
  import mxu_pkg::addr_t;
  import mxu_pkg::row_data_t;
  import mxu_pkg::mem_req_t;
  import mxu_pkg::mem_rsp_t;
  import mxu_pkg::N_TAGS;
  import mxu_att_pkg::*;

  parameter int LATENCY = 6;  // LSU response delay in cycles
  parameter int RESET_CYCLES = 4;
  parameter int TIMEOUT_CYCLES = 5000;

  localparam int MAX_READS = 256;
  localparam int MAX_WRITES = 64;
  localparam int O_WORDS_PER_ROW = 16;

  logic clk;
  logic rst_n;

  logic cmd_valid;
  logic cmd_ready;
  att_cmd_t cmd;
  logic abort;
  logic done_valid;
  att_done_t done;
  logic idle;
  logic reg_valid;
  logic reg_ready;
  logic reg_write;
  logic [REG_ADDR_W-1:0] reg_addr;
  logic [REG_W-1:0] reg_wdata;
  logic reg_rvalid;
  logic [REG_W-1:0] reg_rdata;
  logic mem_req_valid;
  logic mem_req_ready;
  mem_req_t mem_req;
  logic mem_rsp_valid;
  mem_rsp_t mem_rsp;
  logic mem_idle;

  mxu_att_top dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_scan_en      (1'b0),
      .i_cmd_valid    (cmd_valid),
      .o_cmd_ready    (cmd_ready),
      .i_cmd          (cmd),
      .i_abort        (abort),
      .o_done_valid   (done_valid),
      .o_done         (done),
      .o_idle         (idle),
      .i_reg_valid    (reg_valid),
      .o_reg_ready    (reg_ready),
      .i_reg_write    (reg_write),
      .i_reg_addr     (reg_addr),
      .i_reg_wdata    (reg_wdata),
      .o_reg_rvalid   (reg_rvalid),
      .o_reg_rdata    (reg_rdata),
      .o_mem_req_valid(mem_req_valid),
      .i_mem_req_ready(mem_req_ready),
      .o_mem_req      (mem_req),
      .i_mem_rsp_valid(mem_rsp_valid),
      .i_mem_rsp      (mem_rsp),
      .i_mem_idle     (mem_idle)
  );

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

  // CASE
  // The command, every row it may read and the O rows it must write, from dv/gl/gen_att_gl.sh.
  logic [7:0] command_id;
  addr_t desc_addr;
  logic [1:0] expect_status;
  logic [3:0] expect_cause;
  logic [2:0] expect_flags;
  addr_t read_addr[MAX_READS];
  row_data_t read_data[MAX_READS];
  int read_count;
  addr_t write_addr[MAX_WRITES];
  row_data_t write_data[MAX_WRITES];
  int write_count;

  task automatic read_case(input string path);
    int fd;
    int commands;
    int reports;
    string line;
    string key;
    addr_t address;
    row_data_t data;
    logic [7:0] id;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("RESULT: FAIL cannot open %s", path);
      $fatal(1);
    end
    commands    = 0;
    reports     = 0;
    read_count  = 0;
    write_count = 0;
    while (!$feof(fd)) begin
      line = "";
      void'($fgets(line, fd));
      if ($sscanf(line, "%s", key) != 1 || key == "#") begin
        continue;
      end
      if (key == "command" && $sscanf(line, "command %h %h", id, address) == 2) begin
        command_id = id;
        desc_addr  = address;
        commands++;
      end else if (key == "report" &&
                   $sscanf(line, "report %h %h %h", expect_status, expect_cause, expect_flags) == 3)
      begin
        reports++;
      end else if (key == "read" && read_count < MAX_READS &&
                   $sscanf(line, "read %h %h", address, data) == 2) begin
        read_addr[read_count] = address;
        read_data[read_count] = data;
        read_count++;
      end else if (key == "write" && write_count < MAX_WRITES &&
                   $sscanf(line, "write %h %h", address, data) == 2) begin
        write_addr[write_count] = address;
        write_data[write_count] = data;
        write_count++;
      end else begin
        $display("RESULT: FAIL unexpected line in %s: %s", path, line);
        $fatal(1);
      end
    end
    $fclose(fd);
    if (commands != 1 || reports != 1 || read_count == 0 || write_count == 0) begin
      $display("RESULT: FAIL %s holds %0d commands, %0d reports, %0d reads, %0d writes", path,
               commands, reports, read_count, write_count);
      $fatal(1);
    end
  endtask

  function automatic int read_index(input addr_t address);
    for (int i = 0; i < read_count; i++) begin
      if (read_addr[i] === address) return i;
    end
    return -1;
  endfunction

  function automatic int write_index(input addr_t address);
    for (int i = 0; i < write_count; i++) begin
      if (write_addr[i] === address) return i;
    end
    return -1;
  endfunction

  // REFERENCE CHECK OF THE CASE
  // The RTL run computes the results again with the reference model from the same rows, so
  // a case file that no longer matches the model fails there. Icarus cannot compile the model.
`ifdef GL_RTL
  task automatic check_case();
    mxu_att_ref_pkg::mxu_att_mem_image image;
    mxu_att_ref_pkg::mxu_att_ref_model model;
    int index;
    int errors_before;

    errors_before = errors;
    image = new;
    for (int i = 0; i < read_count; i++) image.write_row(read_addr[i], read_data[i]);
    model = new(image);
    model.run(desc_addr);
    if (model.status != expect_status || model.cause != expect_cause ||
        model.flags != expect_flags) begin
      fail($sformatf("case report %0d %0d %03b, the model gives %0d %0d %03b", expect_status,
                     expect_cause, expect_flags, model.status, model.cause, model.flags));
    end
    if (model.reads.size() != read_count) begin
      fail($sformatf("case holds %0d read rows, the model reads %0d", read_count,
                     model.reads.size()));
    end
    foreach (model.reads[address]) begin
      if (read_index(address) < 0) fail($sformatf("the model reads row %h outside the case", address));
    end
    if (model.o_rows.size() != write_count) begin
      fail($sformatf("case holds %0d O rows, the model writes %0d", write_count,
                     model.o_rows.size()));
    end
    foreach (model.o_rows[i]) begin
      index = write_index(model.o_rows[i].addr);
      if (index < 0 || write_data[index] !== model.o_rows[i].data) begin
        fail($sformatf("case O row %h differs from the model", model.o_rows[i].addr));
      end
    end
    if (errors == errors_before) $display("gl: the case matches the reference model");
  endtask
`endif

  // MEMORY AND REPORT TRACKING
  row_data_t written[MAX_WRITES];
  int write_seen[MAX_WRITES];
  int read_seen[MAX_READS];
  int writes;
  int reads;
  int reports;
  int sent;
  logic [N_TAGS-1:0] tag_busy;
  mem_req_t held_req;
  logic held_valid;

  // LSU MODEL
  // Fixed latency, one response a cycle, and ready low one cycle in five.
  logic [LATENCY-1:0] pipe_valid;
  mem_rsp_t pipe_rsp[LATENCY];
  int outstanding;
  int cycle;

  task automatic check_known(input string phase);
    if ($isunknown(cmd_ready)) fail({phase, ": o_cmd_ready unknown"});
    if ($isunknown(done_valid)) fail({phase, ": o_done_valid unknown"});
    if ($isunknown(idle)) fail({phase, ": o_idle unknown"});
    if ($isunknown(reg_ready)) fail({phase, ": o_reg_ready unknown"});
    if ($isunknown(reg_rvalid)) fail({phase, ": o_reg_rvalid unknown"});
    if ($isunknown(mem_req_valid)) fail({phase, ": o_mem_req_valid unknown"});
  endtask

  task automatic check_reset_outputs();
    if (cmd_ready !== 1'b0) fail($sformatf("reset: o_cmd_ready is %b", cmd_ready));
    if (done_valid !== 1'b0) fail($sformatf("reset: o_done_valid is %b", done_valid));
    if (reg_ready !== 1'b0) fail($sformatf("reset: o_reg_ready is %b", reg_ready));
    if (reg_rvalid !== 1'b0) fail($sformatf("reset: o_reg_rvalid is %b", reg_rvalid));
    if (mem_req_valid !== 1'b0) fail($sformatf("reset: o_mem_req_valid is %b", mem_req_valid));
  endtask

  // Outputs are sampled at the falling edge, and the taken transfers happen at the next
  // rising edge. Inputs change 1 ns after the rising edge.
  task automatic sample_cycle();
    int index;
    att_done_t expected;
    mem_rsp_t response;

    check_known("after reset");
    if (cycle == 1 && (cmd_ready !== 1'b1 || reg_ready !== 1'b1)) begin
      fail($sformatf("first cycle after reset: o_cmd_ready %b o_reg_ready %b", cmd_ready,
                     reg_ready));
    end

    if (cmd_valid && cmd_ready === 1'b1) begin
      sent++;
    end

    if (reg_rvalid === 1'b1) begin
      fail("register read data with no read sent");
    end

    // DONE REPORT
    if (done_valid === 1'b1) begin
      expected        = '0;
      expected.id     = command_id;
      expected.status = status_e'(expect_status);
      expected.cause  = expect_cause;
      expected.flags  = expect_flags;
      if (done !== expected) begin
        fail($sformatf("report id %h status %0d cause %0d stream %0d flags %03b addr %h", done.id,
                       done.status, done.cause, done.stream, done.flags, done.addr));
      end
      if (writes != write_count) begin
        fail($sformatf("report after %0d of %0d O rows were written", writes, write_count));
      end
      reports++;
    end

    // A request held against ready low must not change.
    if (held_valid && (mem_req_valid !== 1'b1 || mem_req !== held_req)) begin
      fail("request changed or dropped before it was taken");
    end
    held_valid = mem_req_valid === 1'b1 && !mem_req_ready;
    held_req   = mem_req;

    // REQUESTS
    if (mem_req_valid === 1'b1 && mem_req_ready) begin
      response     = 'x;
      response.tag = mem_req.tag;
      // Icarus misjudges $isunknown of a concatenation of struct members, so each is tested.
      if ($isunknown(mem_req.write) || $isunknown(mem_req.tag) || $isunknown(mem_req.addr)) begin
        fail($sformatf("request with unknown fields: write %b tag %h addr %h", mem_req.write,
                       mem_req.tag, mem_req.addr));
      end else begin
        if (tag_busy[mem_req.tag]) fail($sformatf("tag %0d reused while outstanding", mem_req.tag));
        tag_busy[mem_req.tag] = 1'b1;
        if (mem_req.write) begin
          index = write_index(mem_req.addr);
          if (index < 0) begin
            fail($sformatf("write to %h, not an O row of the command", mem_req.addr));
          end else begin
            written[index] = mem_req.data;
            write_seen[index]++;
          end
          writes++;
        end else begin
          index = read_index(mem_req.addr);
          if (index < 0) fail($sformatf("read of %h, not a row of the command", mem_req.addr));
          else begin
            response.data = read_data[index];
            read_seen[index]++;
          end
          reads++;
        end
      end
      response.fault = 1'b0;
      response.cause = '0;
      if (pipe_valid[0]) begin
        fail("request while the LSU model pipe is full");
      end
      pipe_valid[0] = 1'b1;
      pipe_rsp[0]   = response;
      outstanding++;
    end
  endtask

  task automatic drive_cycle();
    // LSU: shift the pipe and present the oldest entry
    mem_rsp_valid = pipe_valid[LATENCY-1];
    mem_rsp       = pipe_valid[LATENCY-1] ? pipe_rsp[LATENCY-1] : 'x;
    if (pipe_valid[LATENCY-1]) begin
      outstanding--;
      tag_busy[mem_rsp.tag] = 1'b0;
    end
    for (int i = LATENCY - 1; i > 0; i--) begin
      pipe_valid[i] = pipe_valid[i-1];
      pipe_rsp[i]   = pipe_rsp[i-1];
    end
    pipe_valid[0] = 1'b0;
    mem_idle      = outstanding == 0;
    mem_req_ready = (cycle % 5) != 4;

    // Host: offer the command until it is taken, data unknown while nothing is offered
    cmd_valid     = sent == 0;
    cmd           = 'x;
    if (sent == 0) begin
      cmd.id        = command_id;
      cmd.desc_addr = desc_addr;
    end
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
  string case_path;
  int first_report;

  initial begin
    if (!$value$plusargs("case=%s", case_path)) case_path = "dv/gl/att_gl_case.txt";
    read_case(case_path);
    $display("gl: attention command %h at %h, %0d rows to read, %0d O rows", command_id,
             desc_addr, read_count, write_count);
`ifdef GL_RTL
    check_case();
`endif

    // RESET
    // Only the inputs are driven. Every flop and RAM word of the netlist starts unknown.
    rst_n         = 1'b0;
    cmd_valid     = 1'b0;
    cmd           = 'x;
    abort         = 1'b0;
    reg_valid     = 1'b0;
    reg_write     = 1'bx;
    reg_addr      = 'x;
    reg_wdata     = 'x;
    mem_req_ready = 1'b1;
    mem_rsp_valid = 1'b0;
    mem_rsp       = 'x;
    mem_idle      = 1'b1;
    pipe_valid    = '0;
    outstanding   = 0;
    cycle         = 0;
    sent          = 0;
    reads         = 0;
    writes        = 0;
    reports       = 0;
    tag_busy      = '0;
    held_valid    = 1'b0;
    for (int i = 0; i < MAX_WRITES; i++) write_seen[i] = 0;
    for (int i = 0; i < MAX_READS; i++) read_seen[i] = 0;

    // The five outputs that follow the reset are low from the first cycle, and o_idle is known
    // once the reset has been clocked in.
    #5;
    for (int i = 0; i < RESET_CYCLES; i++) begin
      if (i > 0) begin
        @(negedge clk);
        if ($isunknown(idle)) fail("reset: o_idle unknown");
      end
      check_reset_outputs();
      @(posedge clk);
    end
    #1;
    rst_n = 1'b1;
    drive_cycle();

    // TRAFFIC
    // The cycle limit is the watchdog, and the loop ends once the report is in, every O row
    // written and every response back.
    first_report = 0;
    while (!(reports > 0 && writes >= write_count && outstanding == 0 && idle === 1'b1) &&
           cycle < TIMEOUT_CYCLES) begin
      run_cycle();
      if (reports > 0 && first_report == 0) first_report = cycle - 1;
    end
    if (cycle >= TIMEOUT_CYCLES) begin
      fail($sformatf("watchdog: %0d cycles, command sent %0d, %0d reads, %0d of %0d O rows, %0d reports",
                     cycle, sent, reads, writes, write_count, reports));
    end else begin
      $display("gl: reported %0d cycles after reset, idle after %0d, %0d reads and %0d writes",
               first_report, cycle, reads, writes);
    end

    // A few idle cycles after the work, still checked for unknown outputs
    repeat (8) begin
      run_cycle();
    end

    // WRITTEN O ROWS
    if (sent != 1) fail($sformatf("the command was taken %0d times", sent));
    if (reports != 1) fail($sformatf("%0d reports, expected one", reports));
    for (int i = 0; i < read_count; i++) begin
      if (read_seen[i] == 0) fail($sformatf("row %h of the command never read", read_addr[i]));
    end
    for (int i = 0; i < write_count; i++) begin
      if (write_seen[i] != 1) begin
        fail($sformatf("O row %h written %0d times", write_addr[i], write_seen[i]));
        continue;
      end
      for (int e = 0; e < O_WORDS_PER_ROW; e++) begin
        if (written[i][32*e+:32] !== write_data[i][32*e+:32]) begin
          fail($sformatf("O row %h word %0d is %h, expected %h", write_addr[i], e,
                         written[i][32*e+:32], write_data[i][32*e+:32]));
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
