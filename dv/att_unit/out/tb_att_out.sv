// Output testbench: the reciprocal divider and the output lane against generated vectors.
module tb_att_out;
  import mxu_att_pkg::*;

  localparam int TIMEOUT = 200_000;
  localparam int MAX_REPORTS = 10;
  localparam int DIV_LATENCY = 16;  // i_start to o_valid
  localparam int LANE_STAGES = 3;

  logic  clk;
  logic  rst_n;
  int    cycle;
  int    errors;
  string dir;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic logic [31:0] next_hex(int fd);
    logic [31:0] value;
    value = '0;
    void'($fscanf(fd, "%h", value));
    return value;
  endfunction

  function automatic int open_cases(string name);
    int fd;
    string header;
    fd = $fopen({dir, "/", name}, "r");
    if (fd == 0) begin
      $display("RESULT: FAIL tb_att_out cannot open %s/%s", dir, name);
      $fatal(1);
    end
    void'($fgets(header, fd));  // the generator's line
    return fd;
  endfunction

  // DIVIDER
  logic  div_start;
  fp32_t div_num;
  fp32_t div_den;
  logic  div_valid;
  fp32_t div_quotient;
  int    div_checked;

  mxu_att_div u_div (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_flush   (1'b0),
      .i_start   (div_start),
      .i_num     (div_num),
      .i_den     (div_den),
      .o_valid   (div_valid),
      .o_quotient(div_quotient)
  );

  task automatic run_div();
    int fd;
    fd = open_cases("out_div.hex");
    while (!$feof(
        fd
    )) begin
      logic [31:0] num;
      fp32_t den;
      fp32_t expected;
      int wait_cycles;
      if ($fscanf(fd, "%h", num) != 1) break;
      den = next_hex(fd);
      expected = next_hex(fd);
      @(negedge clk);
      div_start = 1'b1;
      div_num   = num;
      div_den   = den;
      @(negedge clk);
      div_start = 1'b0;
      // operands may change once started
      div_num = $urandom;
      div_den = $urandom;
      wait_cycles = 1;
      while (!div_valid && wait_cycles < 4 * DIV_LATENCY) begin
        @(negedge clk);
        wait_cycles++;
      end
      if (!div_valid) begin
        fail($sformatf("divider %h / %h never finished", num, den));
      end else begin
        div_checked++;
        if (wait_cycles != DIV_LATENCY) fail($sformatf("divider took %0d cycles", wait_cycles));
        if (div_quotient !== expected) begin
          fail($sformatf("divider %h / %h = %h, expected %h", num, den, div_quotient, expected));
        end
      end
      repeat ($urandom_range(0, 2)) @(negedge clk);
    end
    $fclose(fd);
  endtask

  // OUTPUT LANE
  typedef struct {
    fp32_t o;
    fp32_t r;
    logic  nan;
    logic  bf16;
    fp32_t result;
    logic  overflow;
  } lane_case_t;

  logic       lane_en;
  fp32_t      lane_o;
  fp32_t      lane_r;
  logic       lane_nan;
  logic       lane_bf16;
  fp32_t      lane_result;
  logic       lane_overflow;
  lane_case_t lane_cases    [$];
  int         lane_checked;

  mxu_att_out_lane u_lane (
      .i_clk     (clk),
      .i_en      (lane_en),
      .i_o       (lane_o),
      .i_r       (lane_r),
      .i_nan     (lane_nan),
      .i_bf16    (lane_bf16),
      .o_result  (lane_result),
      .o_overflow(lane_overflow)
  );

  task automatic run_lane();
    int fd;
    int index;
    int stage [LANE_STAGES + 1];  // case index held by each stage, -1 for none
    fd = open_cases("out_lane.hex");
    while (!$feof(
        fd
    )) begin
      lane_case_t c;
      logic [31:0] o;
      if ($fscanf(fd, "%h", o) != 1) break;
      c.o = o;
      c.r = next_hex(fd);
      c.nan = next_hex(fd) != 0;
      c.bf16 = next_hex(fd) != 0;
      c.result = next_hex(fd);
      c.overflow = next_hex(fd) != 0;
      lane_cases.push_back(c);
    end
    $fclose(fd);

    for (int s = 0; s <= LANE_STAGES; s++) stage[s] = -1;
    index = 0;
    while (index < lane_cases.size() || stage[1] >= 0 || stage[2] >= 0 || stage[3] >= 0) begin
      @(negedge clk);
      // result of the case in the last stage, with the format it needs
      if (stage[LANE_STAGES] >= 0) begin
        lane_case_t c;
        c = lane_cases[stage[LANE_STAGES]];
        lane_bf16 = c.bf16;
        #1;
        lane_checked++;
        if (lane_result !== c.result || lane_overflow !== c.overflow) begin
          fail($sformatf(
               "lane %h x %h nan %0d bf16 %0d: got %h overflow %0d, expected %h %0d",
               c.o,
               c.r,
               c.nan,
               c.bf16,
               lane_result,
               lane_overflow,
               c.result,
               c.overflow
               ));
        end
      end
      // stall one cycle in five
      lane_en = $urandom_range(0, 4) != 0;
      if (index < lane_cases.size()) begin
        lane_o   = lane_cases[index].o;
        lane_r   = lane_cases[index].r;
        lane_nan = lane_cases[index].nan;
        stage[0] = index;
      end else begin
        lane_o   = $urandom;
        lane_r   = $urandom;
        lane_nan = 1'($urandom);
        stage[0] = -1;
      end
      @(posedge clk);
      if (lane_en) begin
        for (int s = LANE_STAGES; s > 0; s--) stage[s] = stage[s-1];
        if (stage[1] >= 0) index++;
      end else if (stage[LANE_STAGES] >= 0) begin
        // a held result is checked again, which it must pass again
        lane_checked--;
      end
    end
  endtask


  // OUTPUT UNIT
  att_ctx_t      [ N_BANKS-1:0]             ctx;
  att_bank_evt_t                            lfin;
  att_rows_t     [ N_BANKS-1:0]             rows;
  att_bank_evt_t                            obank_done;
  logic          [ N_BANKS-1:0]             obank_busy;
  att_o_rd_t                                out_rd;
  logic          [PV_LANES-1:0][FP32_W-1:0] out_rd_data;
  logic          [ N_BANKS-1:0][ D_MAX-1:0] elem_nan;
  logic          [ N_BANKS-1:0]             v_invalid;
  logic          [ N_BANKS-1:0]             read_stop;
  att_wr_req_t                              o_req;
  logic                                     o_gnt;
  att_out_done_t                            out_done;
  fp32_t                                    o_words     [N_BANKS][O_WORDS][PV_LANES];
  int                                       unit_rows;

  mxu_att_out u_out (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_flush      (1'b0),
      .i_ctx        (ctx),
      .i_lfin       (lfin),
      .i_rows       (rows),
      .i_obank_done (obank_done),
      .o_obank_busy (obank_busy),
      .o_out_rd     (out_rd),
      .i_out_rd_data(out_rd_data),
      .i_elem_nan   (elem_nan),
      .i_v_invalid  (v_invalid),
      .i_read_stop  (read_stop),
      .i_stop_all   (1'b0),
      .o_o_req      (o_req),
      .i_o_gnt      (o_gnt),
      .o_out_done   (out_done)
  );

  // O bank read port as the PV unit gives it
  always @(posedge clk) begin
    if (out_rd.valid) begin
      if (!obank_busy[out_rd.bank]) fail("read of a bank that is not busy");
      for (int i = 0; i < PV_LANES; i++) out_rd_data[i] <= o_words[out_rd.bank][out_rd.addr][i];
    end
  end

  task automatic run_unit();
    int fd;
    int jobs;
    fd = open_cases("out_unit.hex");
    jobs = int'(next_hex(fd));
    lfin = '0;
    obank_done = '0;
    o_gnt = 1'b0;
    unit_rows = 0;
    for (int job = 0; job < jobs; job++) begin
      logic bank;
      logic [G_W-1:0] g_rows;
      int depth;
      int writes;
      int got;
      int start_cycle;
      logic read_stop_job;
      flags_t flags;
      bank = next_hex(fd) != 0;
      g_rows = G_W'(next_hex(fd));
      ctx[bank].g = g_rows;
      ctx[bank].d128 = next_hex(fd) != 0;
      ctx[bank].out_bf16 = next_hex(fd) != 0;
      read_stop_job = next_hex(fd) != 0;
      ctx[bank].out_scale = next_hex(fd);
      ctx[bank].o_addr[63:32] = next_hex(fd);
      ctx[bank].o_addr[31:0] = next_hex(fd);
      rows[bank].invalid = next_hex(fd) != 0;
      rows[bank].range = next_hex(fd) != 0;
      depth = ctx[bank].d128 ? 128 : 64;
      for (int g = 0; g < G_MAX; g++) rows[bank].l[g] = next_hex(fd);
      for (int g = 0; g < G_MAX; g++) rows[bank].row_nan[g] = next_hex(fd) != 0;
      elem_nan[bank] = '0;
      for (int d = 0; d < depth; d++) elem_nan[bank][d] = next_hex(fd) != 0;
      v_invalid[bank] = |elem_nan[bank];
      for (int g = 0; g < G_MAX; g++) begin
        for (int d = 0; d < depth; d++) o_words[bank][8*g+d/16][d%16] = next_hex(fd);
      end
      flags = flags_t'(next_hex(fd));
      writes = int'(next_hex(fd));
      read_stop[bank] = read_stop_job;

      // reciprocals, then the bank a few cycles later
      // Job 1 finishes its bank before its reciprocals are ready, so out must hold the bank
      // until they are.
      @(negedge clk);
      lfin = '{valid: 1'b1, bank: bank};
      @(negedge clk);
      lfin = '0;
      repeat (job == 1 ? 2 : $urandom_range(16, 40)) @(negedge clk);
      obank_done  = '{valid: 1'b1, bank: bank};
      start_cycle = cycle;
      @(negedge clk);
      obank_done = '0;
      if (!obank_busy[bank]) fail("bank not busy after obank_done");

      got = 0;
      while (!out_done.valid) begin
        // grants always on the first job, then with backpressure
        o_gnt = o_req.valid && (job == 0 || $urandom_range(0, 3) != 0);
        if (o_gnt) begin
          mxu_pkg::addr_t addr;
          logic [31:0] word;
          addr[63:32] = next_hex(fd);
          addr[31:0]  = next_hex(fd);
          if (got == 0 && job == 0)
            $display("first write request %0d cycles after obank_done", cycle - start_cycle);
          if (got >= writes) fail($sformatf("job %0d extra write", job));
          if (o_req.addr !== addr || o_req.bank !== bank) begin
            fail($sformatf(
                 "job %0d row %0d address %h bank %0d, expected %h",
                 job,
                 got,
                 o_req.addr,
                 o_req.bank,
                 addr
                 ));
          end
          for (int k = 0; k < 16; k++) begin
            word = next_hex(fd);
            if (o_req.data[32*k+:32] !== word) begin
              fail($sformatf(
                   "job %0d row %0d word %0d = %h, expected %h",
                   job,
                   got,
                   k,
                   o_req.data[32*k+:32],
                   word
                   ));
            end
          end
          got++;
          unit_rows++;
        end
        @(negedge clk);
        o_gnt = 1'b0;
        if (cycle - start_cycle > 1000) begin
          fail($sformatf("job %0d never done", job));
          break;
        end
      end
      if (got != writes) fail($sformatf("job %0d wrote %0d rows, expected %0d", job, got, writes));
      if (out_done.bank !== bank || out_done.flags !== flags) begin
        fail(
            $sformatf(
            "job %0d done bank %0d flags %b, expected %b", job, out_done.bank, out_done.flags, flags
            ));
      end
      @(negedge clk);
      if (obank_busy[bank]) fail("bank still busy after done");
      read_stop[bank] = 1'b0;
    end
    $fclose(fd);
  endtask

  // STIMULUS
  initial begin
    if (!$value$plusargs("cases=%s", dir)) dir = "dv/att_tests/cases";
    errors = 0;
    cycle = 0;
    div_checked = 0;
    lane_checked = 0;
    div_start = 1'b0;
    div_num = '0;
    div_den = '0;
    lane_en = 1'b0;
    lane_o = '0;
    lane_r = '0;
    lane_nan = 1'b0;
    lane_bf16 = 1'b0;
    lfin = '0;
    obank_done = '0;
    o_gnt = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    run_div();
    run_lane();
    ctx = '0;
    rows = '0;
    elem_nan = '0;
    v_invalid = '0;
    read_stop = '0;
    run_unit();

    if (div_checked == 0 || lane_checked != lane_cases.size() || unit_rows == 0) begin
      fail("not every case was checked");
    end
    if (errors != 0) begin
      $display("RESULT: FAIL tb_att_out %0d errors", errors);
      $fatal(1);
    end
    $display("checked %0d quotients, %0d output lane cases and %0d written rows", div_checked,
             lane_checked, unit_rows);
    $display("RESULT: PASS tb_att_out");
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (TIMEOUT) @(posedge clk);
    $display("RESULT: FAIL tb_att_out watchdog after %0d cycles", TIMEOUT);
    $fatal(1);
  end

endmodule
