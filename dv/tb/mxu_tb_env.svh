typedef class mxu_tb_rules;

class mxu_tb_env;
  virtual mxu_tb_if vif;
  virtual mxu_tb_gate_if gate_vif;
  mxu_tb_cfg cfg;
  mxu_ref_model model;
  mxu_tb_lsu lsu;
  mxu_tb_core core;
  mxu_tb_scoreboard sb;
  mxu_tb_gate_monitor gate;
  mxu_tb_rules rules;
  mxu_tb_item item;  // the last drawn micro-op
  mxu_tb_payload payload;  // the last drawn tile image

  int cycle;
  event tick;
  int reset_left;  // reset cycles still to drive
  bit rst_n;  // driven in the current cycle
  bit scan_en;  // low unless a scan test raises it
  bit mem_idle_seen;  // i_mem_idle high since reset ended
  int reset_end_cycle = -1;  // first cycle out of reset
  bit trace;  // print every port event
  bit ready_in_reset;  // the LSU model may raise i_mem_req_ready in reset
  int reset_cycles;  // cycles of the current reset so far
  bit accepted_since_reset;

  // samples of the cycle that just ended
  bit s_ready;
  bit s_issued_valid;
  id_t s_issued_id;
  bit s_done_valid;
  mem_done_t s_done;
  bit s_trap_valid;
  id_t s_trap_id;
  bit s_result_valid;
  result_t s_result;
  bit s_idle;
  bit s_req_valid;
  mem_req_t s_req;
  bit s_accepted;
  mxu_tb_op s_issued_op;
  logic [ROWS-1:0][COLS-1:0] s_gate_open;

  int issue_of[int];  // program number to issue cycle
  int accept_of[int];
  int trap_cycles[$];
  int flush_cycles[$];

  // request hold check
  bit req_waiting;
  mem_req_t req_waiting_data;

  function new(virtual mxu_tb_if vif, virtual mxu_tb_gate_if gate_vif);
    this.vif      = vif;
    this.gate_vif = gate_vif;
    cfg           = new();
    model         = new();
    lsu           = new(cfg);
    core          = new(cfg);
    sb            = new(model, lsu);
    gate          = new(model, sb);
    rules         = new(this);
    item     = new();
    payload  = new();
  endfunction

  function void error(string message);
    sb.error(message);
  endfunction

  // MAIN LOOP
  task run();
    rst_n             = 1'b0;
    reset_left        = 4;
    vif.rst_n         = 1'b0;
    vif.scan_en       = 1'b0;
    vif.uop_valid     = 1'b0;
    vif.uop           = '0;
    vif.flush         = 1'b0;
    vif.mem_req_ready = 1'b0;
    vif.mem_rsp_valid = 1'b0;
    vif.mem_rsp       = '0;
    vif.mem_idle      = 1'b1;
    forever begin
      @(vif.cb);
      cycle++;
      sb.cycle = cycle;
      step();
      sb.cov.sample(this);
      drive();
      rules.step();
      ->tick;
    end
  endtask

  function void step();
    s_ready        = vif.cb.uop_ready;
    s_issued_valid = vif.cb.issued_valid;
    s_issued_id    = vif.cb.issued_id;
    s_done_valid   = vif.cb.done_valid;
    s_done         = vif.cb.done;
    s_trap_valid   = vif.cb.trap_valid;
    s_trap_id      = vif.cb.trap_id;
    s_result_valid = vif.cb.result_valid;
    s_result       = vif.cb.result;
    s_idle         = vif.cb.idle;
    s_req_valid    = vif.cb.mem_req_valid;
    s_req          = vif.cb.mem_req;
    s_accepted     = 1'b0;
    s_issued_op    = null;
    s_gate_open    = gate_vif.cb.acc_gate_open;

    if (trace) trace_cycle();
    if (!rst_n) begin
      reset_cycles++;
      reset_cycle();
      lsu.retire(cycle);
      return;
    end
    reset_cycles = 0;

    // LSU response of this cycle, which the unit drops until it saw i_mem_idle
    if (lsu.rsp_valid && !lsu.rsp_stale) sb.response(lsu.rsp);

    // reports
    if (s_done_valid) begin
      mxu_tb_op op = core.live.exists(s_done.id) ? core.live[s_done.id] : null;
      sb.mem_done(op, s_done);
      if (op != null && op.is_mem() && op.issued && !op.done) core.mem_done(op);
    end
    if (s_issued_valid) begin
      s_issued_op = core.issued(s_issued_id, cycle);
      if (s_issued_op == null) begin
        string detail = "";
        if (core.discarded.exists(s_issued_id)) detail = ", it was flushed";
        error($sformatf("issued id %0d is not the oldest queued op%s", s_issued_id, detail));
      end else begin
        sb.issued(s_issued_op);
        gate.issued(s_issued_op, cycle);
        issue_of[s_issued_op.number] = cycle;
      end
    end
    gate.sample_gates(cycle, s_gate_open);

    // LSU request
    if (s_req_valid) begin
      if (!mem_idle_seen) error("LSU request before i_mem_idle was seen after reset");
      if (req_waiting && s_req != req_waiting_data) error("LSU request changed before taken");
      if (lsu.ready) begin
        string violation;
        int row = -1;

        // The scoreboard names the row first, so the LSU can aim faults at rows.
        sb.request(s_req);
        if (sb.tag_op[s_req.tag] != null) row = sb.tag_row[s_req.tag];
        violation = lsu.take(s_req, cycle, row);
        if (violation != "") error(violation);
        req_waiting = 1'b0;
      end else begin
        req_waiting      = 1'b1;
        req_waiting_data = s_req;
      end
    end else if (req_waiting) begin
      error("LSU request withdrawn before taken");
      req_waiting = 1'b0;
    end
    lsu.retire(cycle);

    // results
    begin
      mxu_tb_op op = sb.result(s_result_valid, s_result);
      if (op != null) core.retire(op);
    end

    sb.idle_check(s_idle, s_issued_valid, core.pending_q.size());
    if (!s_idle && !accepted_since_reset) error("o_idle low after reset with no op accepted since");

    // issue handshake and flush
    if (core.valid && s_ready && !core.flush) begin
      accept_of[core.offer.number] = cycle;
      core.accepted(cycle);
      sb.accepted();
      s_accepted = 1'b1;
      accepted_since_reset = 1'b1;
    end
    if (core.flush) begin
      flush_cycles.push_back(cycle);
      sb.flushed();
      core.flushed(cycle);
    end
    if (s_trap_valid) begin
      trap_cycles.push_back(cycle);
      sb.trap(s_trap_id);
      core.trap(cycle);
    end
    sb.cycle_end();
    if (model.queue_count() != core.pending_q.size()) begin
      error($sformatf("model counts %0d queued ops, the core model %0d", model.queue_count(),
                      core.pending_q.size()));
    end
    sb.check_model();
  endfunction

  function void reset_cycle();
    if (s_ready) error("o_uop_ready high in reset");
    if (s_req_valid) error("LSU request in reset");
    accepted_since_reset = 1'b0;

    // In the first reset cycle o_idle still shows the state before the reset, and it is
    // high from the second.
    if (reset_cycles == 1 && cycle > 1) sb.idle_check(s_idle, 1'b0, core.pending_q.size());
    if (reset_cycles > 1 && !s_idle) error($sformatf("o_idle low in reset cycle %0d", reset_cycles));

    // The power-on cycle is exempt, because registers hold no state before the first reset.
    if ((s_issued_valid || s_done_valid || s_trap_valid || s_result_valid) && cycle > 1) begin
      error("report output high in reset");
    end
    if (reset_end_cycle >= 0) begin
      // first cycle of this reset
      reset_end_cycle = -1;
      sb.reset();
      gate.reset();
      core.reset();
      lsu.mark_stale();
      req_waiting = 1'b0;
    end
  endfunction

  // One line per port event, with +TRACE
  function void trace_cycle();
    if (core.valid && core.flush) $display("%0d flush with offer", cycle);
    else if (core.flush) $display("%0d flush", cycle);
    if (core.valid && s_ready)
      $display("%0d offer id %0d %s taken", cycle, core.uop.id, core.uop.op.name());
    if (s_issued_valid) $display("%0d issued id %0d", cycle, s_issued_id);
    if (s_done_valid) begin
      $display("%0d done id %0d fault %0d row %0d cause %0d", cycle, s_done.id, s_done.fault,
               s_done.row, s_done.cause);
    end
    if (s_trap_valid) $display("%0d trap id %0d", cycle, s_trap_id);
    if (s_result_valid) $display("%0d result id %0d", cycle, s_result.id);
    if (s_req_valid) begin
      $display("%0d request write %0d tag %0d addr 0x%0h taken %0d", cycle, s_req.write, s_req.tag,
               s_req.addr, lsu.ready);
    end
    if (lsu.rsp_valid) begin
      $display("%0d response tag %0d fault %0d stale %0d", cycle, lsu.rsp.tag, lsu.rsp.fault,
               lsu.rsp_stale);
    end
  endfunction

  function void drive();
    bit next_rst_n = (reset_left == 0);
    if (reset_left > 0) reset_left--;
    if (next_rst_n && !rst_n) begin
      reset_end_cycle = cycle + 1;
      mem_idle_seen   = 1'b0;
    end
    rst_n = next_rst_n;

    lsu.plan(cycle + 1);
    core.no_flush = core.prompt_after_reset && reset_end_cycle == cycle + 1;
    core.plan(cycle + 1);
    if (cfg.flush_on_fault && lsu.rsp_valid && lsu.rsp.fault && !lsu.rsp_stale) core.flush = 1'b1;
    if (rst_n && lsu.idle) mem_idle_seen = 1'b1;

    vif.cb.rst_n         <= rst_n;
    vif.cb.scan_en       <= scan_en;
    vif.cb.uop_valid     <= core.valid;
    vif.cb.uop           <= core.uop;
    vif.cb.flush         <= core.flush;
    // The simulator drives a clocking output only when the value changes from the last one
    // it drove, which starts random, so the reset value is driven through the block too.
    vif.cb.mem_req_ready <= (rst_n || ready_in_reset) && lsu.ready;
    vif.cb.mem_rsp_valid <= lsu.rsp_valid;
    vif.cb.mem_rsp       <= lsu.rsp;
    vif.cb.mem_idle      <= lsu.idle;
  endfunction

  // TEST SERVICES
  task wait_cycles(int n);
    repeat (n) @(tick);
  endtask

  // Resets for n cycles starting with the next cycle
  task reset(int n);
    reset_left = n;
    @(tick);
    while (!rst_n || reset_left > 0) @(tick);
  endtask

  // Returns the program number of the op
  function int push(uop_t u);
    if (trace) $display("%0d push %0d %h", cycle, core.numbers, u);
    core.push(u);
    return core.numbers - 1;
  endfunction

  function void mem_write(addr_t a, row_data_t d);
    lsu.write_row(a, d);
    model.mem_write(a, d);
    sb.check_addr[a] = 1'b1;
  endfunction

  function int push_after_reset(uop_t u);
    core.push_after_reset(u);
    return core.numbers - 1;
  endfunction

  // Writes a tile image to memory and loads it
  function void load_tile(int tile, addr_t base, row_data_t rows[ROWS]);
    for (int r = 0; r < ROWS; r++) mem_write(base + addr_t'(r * ROW_BYTES), rows[r]);
    void'(push(mk_load(tile, base)));
  endfunction

  // Pushes the drawn op. A LOAD first gets the payload in every byte of its rows
  // that the model does not know, so it never reads undefined memory. Known bytes
  // are left alone, because an issued STORE may still be on its way to them.
  function int push_item();
    uop_t u = item.uop;
    if (u.op == OP_LOAD && int'(u.tile) < N_TILES) begin
      for (int r = int'(u.row); r < ROWS; r++) begin
        addr_t a = row_addr(u, r);
        for (int n = 0; n < ROW_BYTES; n++) begin
          addr_t byte_addr = a + addr_t'(n);
          if (!model.mem_bytes.exists(byte_addr)) begin
            lsu.mem[byte_addr]         = payload.rows[r][8*n+:8];
            model.mem_bytes[byte_addr] = payload.rows[r][8*n+:8];
          end
        end
        sb.check_addr[a] = 1'b1;
      end
    end
    return push(u);
  endfunction

  function void load_random_tile(int tile, addr_t base);
    row_data_t rows[ROWS];
    foreach (rows[r]) rows[r] = rand_row();
    load_tile(tile, base, rows);
  endfunction

  function bit quiet();
    return core.quiet() && sb.quiet() && rst_n;
  endfunction

  task wait_quiet(int limit = 20000);
    int start = cycle;
    do begin
      @(tick);
      if (cycle - start > limit) begin
        error($sformatf("not idle %0d cycles after the last op was pushed", limit));
        return;
      end
    end while (!(quiet() && s_idle));
  endtask

  // Waits until the op with this program number issues and returns the cycle
  task wait_issue(int number, output int issue_cycle, input int limit = 5000);
    int start = cycle;
    while (!issue_of.exists(number) && cycle - start < limit) @(tick);
    issue_cycle = issue_of.exists(number) ? issue_of[number] : -1;
    if (issue_cycle < 0) error($sformatf("op %0d did not issue within %0d cycles", number, limit));
  endtask

  // Stores every tile and reads FFLAGS, then compares memory with the model
  task finish(addr_t area = 64'hF000_0000);
    wait_quiet();
    if (cfg.read_back) begin
      cfg.fault_per_mille = 0;
      cfg.flush_per_mille = 0;
      for (int t = 0; t < N_TILES; t++) void'(push(mk_store(t, area + addr_t'(t * 1024))));
      void'(push(mk_csrr(CSR_FFLAGS)));
      wait_quiet();
    end
    sb.compare_memory();
    for (int n = 0; n < 8; n++) begin
      @(tick);
      if (!s_idle) error("o_idle fell with nothing to do");
    end
    if (vif.assert_failures != 0) begin
      error($sformatf("%0d interface assertion failures", vif.assert_failures));
    end
  endtask
endclass
