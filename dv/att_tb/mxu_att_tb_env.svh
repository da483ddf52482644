class mxu_att_tb_env;
  virtual mxu_att_tb_if vif;
  mxu_att_tb_cfg cfg;
  mxu_att_tb_mem mem;
  mxu_att_tb_lsu lsu;
  mxu_att_tb_driver drv;
  mxu_att_tb_scoreboard sb;

  int cycle;
  event tick;
  bit trace;
  int reset_left = 4;
  bit rst_n;
  bit scan_en;
  int reset_cycles;
  int reset_end_cycle = -1;  // first cycle out of the last reset
  int idle_hold_left;
  bit mem_idle_seen;  // i_mem_idle driven high since reset ended
  addr_t host_next = 64'h0000_0000_1000_0000;
  int slots;  // K and V areas handed out
  int numbers;
  id_t next_id;
  mxu_att_tb_cmd pushed[$];

  // samples of the cycle that just ended
  bit s_cmd_ready;
  bit s_done_valid;
  att_done_t s_done;
  bit s_idle;
  bit s_reg_ready;
  bit s_reg_rvalid;
  logic [REG_W-1:0] s_reg_rdata;
  bit s_req_valid;
  mem_req_t s_req;

  // request hold
  bit req_waiting;
  mem_req_t req_waiting_data;
  int req_shown;

  // abort progress
  int abort_rsp_cycle = -1;  // last response since the abort
  bit abort_wait_ready;
  int abort_ready_cycle = -1;  // o_cmd_ready high again after the last abort
  int last_stale_rsp = -1;  // response of a request taken before the last reset
  int req_with_rsp;  // cycles with a request taken and a response

  // register reads for the tests
  logic [REG_W-1:0] reg_data[int];
  int reg_pending_number = -1;
  int reg_read_number[$];

  // statistics
  int last_activity;
  int full_cycles;  // command offered while not ready
  int aborts;

  function new(virtual mxu_att_tb_if vif);
    this.vif = vif;
    cfg      = new();
    mem      = new();
    lsu      = new(cfg, mem);
    drv      = new(cfg);
    sb       = new(mem);
  endfunction

  function void error(string message);
    sb.error(message);
  endfunction

  // MAIN LOOP
  task run();
    rst_n             = 1'b0;
    vif.rst_n         = 1'b0;
    vif.scan_en       = 1'b0;
    vif.cmd_valid     = 1'b0;
    vif.cmd           = '0;
    vif.abort         = 1'b0;
    vif.reg_valid     = 1'b0;
    vif.reg_write     = 1'b0;
    vif.reg_addr      = '0;
    vif.reg_wdata     = '0;
    vif.mem_req_ready = 1'b0;
    vif.mem_rsp_valid = 1'b0;
    vif.mem_rsp       = '0;
    vif.mem_idle      = 1'b1;
    forever begin
      @(vif.cb);
      cycle++;
      sb.cycle = cycle;
      step();
      drive();
      ->tick;
    end
  endtask

  function void step();
    bit kv_taken = 1'b0;
    s_cmd_ready  = vif.cb.cmd_ready;
    s_done_valid = vif.cb.done_valid;
    s_done       = vif.cb.done;
    s_idle       = vif.cb.idle;
    s_reg_ready  = vif.cb.reg_ready;
    s_reg_rvalid = vif.cb.reg_rvalid;
    s_reg_rdata  = vif.cb.reg_rdata;
    s_req_valid  = vif.cb.mem_req_valid;
    s_req        = vif.cb.mem_req;
    if (trace) trace_cycle();

    if (!rst_n) begin
      reset_cycles++;
      if (s_req_valid || s_cmd_ready || s_done_valid || s_reg_ready || s_reg_rvalid) begin
        error($sformatf("in reset: o_mem_req_valid %0d o_cmd_ready %0d o_done_valid %0d o_reg_ready %0d o_reg_rvalid %0d",
                        s_req_valid, s_cmd_ready, s_done_valid, s_reg_ready, s_reg_rvalid));
      end
      if (reset_cycles == 1) begin
        foreach (sb.live[n]) sb.live[n].cut = 1'b1;
        sb.reset();
        drv.reset();
        lsu.mark_stale();
        req_waiting = 1'b0;
        abort_wait_ready = 1'b0;
        reg_pending_number = -1;
      end
      lsu.retire();
      return;
    end
    if (reset_cycles > 0) begin
      reset_end_cycle = cycle;
      if (!s_cmd_ready || !s_reg_ready) begin
        error($sformatf("first cycle after reset: o_cmd_ready %0d o_reg_ready %0d", s_cmd_ready,
                        s_reg_ready));
      end
    end
    reset_cycles = 0;

    // read data of a read taken in the last cycle
    if (s_reg_rvalid && reg_read_number.size() > 0) reg_data[reg_read_number.pop_front()] = s_reg_rdata;
    sb.reg_rdata(s_reg_rvalid, s_reg_rdata);

    // LSU response of this cycle
    if (lsu.rsp_valid) begin
      if (lsu.rsp_entry.stale) last_stale_rsp = cycle;
      if (s_req_valid && lsu.ready) req_with_rsp++;
      sb.response(lsu.rsp, lsu.rsp_entry);
      if (!lsu.rsp_entry.stale) begin
        last_activity = cycle;
        if (abort_wait_ready) abort_rsp_cycle = cycle;
      end
    end

    // LSU request
    if (s_req_valid) begin
      if (!mem_idle_seen) error("LSU request before i_mem_idle was seen high after reset");
      if (!req_waiting) req_shown = cycle;
      else if (s_req != req_waiting_data) error("LSU request changed before it was taken");
      if (lsu.ready) begin
        lsu_entry_t e;
        string violation = lsu.take(s_req, cycle, e);
        if (violation != "") error(violation);
        sb.report_now = s_done_valid;
        sb.request(s_req, e, req_shown);
        kv_taken    = sb.last_kv;
        req_waiting = 1'b0;
        last_activity = cycle;
      end else begin
        req_waiting      = 1'b1;
        req_waiting_data = s_req;
      end
    end else if (req_waiting) begin
      error("LSU request withdrawn before it was taken");
      req_waiting = 1'b0;
    end
    lsu.retire();

    // done report
    if (s_done_valid) begin
      sb.done(s_done);
      last_activity = cycle;
    end

    // abort rules
    if (sb.aborting && cycle > sb.abort_cycle && s_cmd_ready) begin
      error($sformatf("o_cmd_ready high in cycle %0d, after the abort in cycle %0d and before its last report",
                      cycle, sb.abort_cycle));
    end
    if (abort_wait_ready) begin
      int limit = (abort_rsp_cycle > sb.abort_cycle ? abort_rsp_cycle : sb.abort_cycle) +
          ABORT_READY_MAX;
      if (s_cmd_ready) begin
        abort_wait_ready  = 1'b0;
        abort_ready_cycle = cycle;
      end else if (!lsu.engine_open(cycle + 1) && cycle > limit) begin
        error($sformatf("o_cmd_ready still low in cycle %0d, %0d cycles after the last response of the abort in cycle %0d",
                        cycle, ABORT_READY_MAX, sb.abort_cycle));
        abort_wait_ready = 1'b0;
      end
    end

    // command handshake
    if (drv.cmd_valid && s_cmd_ready) begin
      mxu_att_tb_cmd c = drv.offer;
      drv.cmd_taken();
      sb.accepted(c);
      last_activity = cycle;
    end else if (drv.cmd_valid) begin
      full_cycles++;
    end

    // register handshake
    if (drv.reg_valid && s_reg_ready) begin
      if (drv.reg_offer.write) begin
        sb.reg_write(drv.reg_offer.addr, drv.reg_offer.wdata);
      end else begin
        sb.reg_read(drv.reg_offer.addr, s_idle);
        reg_read_number.push_back(drv.reg_offer.number);
      end
      drv.reg_taken();
    end

    if (drv.abort) begin
      aborts++;
      if (sb.live.size() > 0) begin
        sb.abort();
        abort_rsp_cycle  = -1;
        abort_wait_ready = 1'b1;
      end
    end

    idle_check();
    sb.cycle_end(!s_idle, kv_taken, s_done_valid, s_done.status);

    if ((sb.live.size() > 0 || lsu.engine_open(cycle + 1)) &&
        cycle - last_activity > cfg.stall_limit) begin
      error($sformatf("no request, response or report for %0d cycles: %s", cfg.stall_limit,
                      sb.pending_summary()));
      last_activity = cycle;
    end
  endfunction

  function void idle_check();
    if (!s_idle) return;
    if (sb.live.size() > 0 && sb.live[0].accept_cycle < cycle) begin
      error($sformatf("o_idle high with %s unreported", sb.live[0].show()));
    end else if (lsu.engine_open(cycle)) begin
      error("o_idle high with a request of the engine outstanding");
    end
  endfunction

  function void trace_cycle();
    sb.trace = 1'b1;
    if (!rst_n) return;
    if (drv.cmd_valid && s_cmd_ready) $display("%0d command %s taken", cycle, drv.offer.show());
    if (s_done_valid) $display("%0d done %s", cycle, show_done(s_done));
    if (drv.abort) $display("%0d abort", cycle);
    if (s_req_valid) begin
      $display("%0d request write %0d tag %0d addr 0x%0h taken %0d", cycle, s_req.write, s_req.tag,
               s_req.addr, lsu.ready);
    end
    if (lsu.rsp_valid) begin
      $display("%0d response tag %0d fault %0d stale %0d", cycle, lsu.rsp.tag, lsu.rsp.fault,
               lsu.rsp_entry.stale);
    end
    if (drv.reg_valid && s_reg_ready) begin
      $display("%0d register %s 0x%02h data 0x%08h", cycle, drv.reg_offer.write ? "write" : "read",
               drv.reg_offer.addr, drv.reg_offer.wdata);
    end
    if (s_reg_rvalid) $display("%0d register read data 0x%08h", cycle, s_reg_rdata);
  endfunction

  function void drive();
    att_cmd_t command = '0;
    bit next_rst_n = (reset_left == 0);
    bit idle;
    if (reset_left > 0) reset_left--;
    if (next_rst_n && !rst_n) begin
      mem_idle_seen  = 1'b0;
      idle_hold_left = cfg.idle_hold;
    end
    rst_n = next_rst_n;

    lsu.plan(cycle + 1);
    drv.plan();
    if (drv.cmd_valid) begin
      command.id        = drv.offer.id;
      command.desc_addr = drv.offer.desc_addr;
    end
    // A held i_mem_idle keeps the engine waiting after the old responses have all arrived.
    idle = lsu.idle && !(rst_n && idle_hold_left > 0);
    if (rst_n && idle_hold_left > 0) idle_hold_left--;
    if (rst_n && idle) mem_idle_seen = 1'b1;

    // Every output goes through the clocking block, including the reset values, because
    // a clocking output is driven only when its value changes.
    vif.cb.rst_n         <= rst_n;
    vif.cb.scan_en       <= scan_en;
    vif.cb.cmd_valid     <= drv.cmd_valid;
    vif.cb.cmd           <= command;
    vif.cb.abort         <= drv.abort;
    vif.cb.reg_valid     <= drv.reg_valid;
    vif.cb.reg_write     <= drv.reg_offer.write;
    vif.cb.reg_addr      <= drv.reg_offer.addr;
    vif.cb.reg_wdata     <= drv.reg_offer.wdata;
    vif.cb.mem_req_ready <= rst_n && lsu.ready;
    vif.cb.mem_rsp_valid <= lsu.rsp_valid;
    vif.cb.mem_rsp       <= lsu.rsp;
    vif.cb.mem_idle      <= idle;
  endfunction

  // TEST SERVICES
  task wait_cycles(int n);
    repeat (n) @(tick);
  endtask

  // Resets for n cycles from the next cycle on
  task reset(int n);
    reset_left = n;
    @(tick);
    while (!rst_n || reset_left > 0) @(tick);
  endtask

  // Starts a reset of n cycles and returns once it is driven. A command pushed then is
  // offered from inside the reset, so it can be taken in the first cycle after it.
  task reset_begin(int n);
    reset_left = n;
    @(tick);
    while (rst_n) @(tick);
  endtask

  task wait_reset_end();
    while (!rst_n || reset_left > 0) @(tick);
    @(tick);
  endtask

  // Places a command in memory and queues it at the host
  function mxu_att_tb_cmd push(mxu_att_tb_stim st);
    mxu_att_tb_cmd c = new();
    st.build(mem, host_next, slots++);
    c.number    = numbers++;
    c.id        = next_id++;
    c.desc_addr = st.desc_addr;
    c.desc      = st.desc;
    c.label     = st.describe();
    pushed.push_back(c);
    drv.push(c);
    if (trace) $display("%0d push %s %s", cycle, c.show(), c.desc_text());
    return c;
  endfunction

  function mxu_att_tb_cmd repush(mxu_att_tb_cmd old);
    mxu_att_tb_cmd c = old.copy(numbers++, next_id++);
    pushed.push_back(c);
    drv.push(c);
    return c;
  endfunction

  function void reg_write(logic [REG_ADDR_W-1:0] addr, logic [REG_W-1:0] data);
    void'(drv.push_reg(1'b1, addr, data));
  endfunction

  task reg_read(logic [REG_ADDR_W-1:0] addr, output logic [REG_W-1:0] data, input int limit = 2000);
    int number = drv.push_reg(1'b0, addr);
    int start = cycle;
    while (!reg_data.exists(number) && cycle - start < limit) @(tick);
    if (!reg_data.exists(number)) begin
      error($sformatf("no read data for register 0x%02h within %0d cycles", addr, limit));
      data = 'x;
      return;
    end
    data = reg_data[number];
    reg_data.delete(number);
  endtask

  function void abort();
    drv.abort_next = 1'b1;
  endfunction

  function bit quiet();
    return drv.quiet() && sb.live.size() == 0 && lsu.idle && !lsu.rsp_valid &&
        reg_read_number.size() == 0 && rst_n;
  endfunction

  // Waits until every command has reported and the LSU is empty, then for o_idle
  task wait_quiet(int limit = 40000);
    int start = cycle;
    while (!quiet()) begin
      @(tick);
      if (cycle - start > limit) begin
        error($sformatf("not quiet %0d cycles after the wait began: %s", limit, sb.pending_summary()));
        return;
      end
    end
    start = cycle;
    while (!s_idle) begin
      @(tick);
      if (cycle - start > 32) begin
        error("o_idle low 32 cycles after the last report and the last response");
        return;
      end
    end
  endtask

  function void report();
    $display("cycles %0d, commands %0d, reports %0d (OK %0d, ERROR %0d, FAULT %0d, ABORTED %0d)",
             cycle, numbers, sb.reports, sb.status_count[0], sb.status_count[1],
             sb.status_count[2], sb.status_count[3]);
    $display("O rows checked %0d, requests %0d, K/V reads %0d, faults %0d, LSU stalls %0d, queue-full cycles %0d, register reads %0d",
             sb.o_rows_checked, lsu.requests, sb.kv_requests, lsu.faults, lsu.stalls, full_cycles,
             sb.reg_reads);
  endfunction
endclass
