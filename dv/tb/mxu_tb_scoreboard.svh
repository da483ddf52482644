class mxu_tb_scoreboard;
  mxu_ref_model model;
  mxu_tb_lsu lsu;
  int cycle;
  int errors;
  string first_error = "";
  int model_errors;

  mxu_tb_op result_q[$];  // READC and CSRR, due one cycle after issue
  mxu_tb_op mem_q[$];  // issued memory ops without a done report, in issue order
  mxu_tb_cov cov;
  mxu_tb_op tag_op[N_TAGS];  // null when the tag is free
  int tag_row[N_TAGS];
  bit check_addr[addr_t];
  int freeze_cycle = -1;  // first fault response since the freeze last lifted
  bit trap_open;  // trap pulsed and no flush after it yet
  int last_mma_issue = -1000;
  int last_c_write[N_C_TILES];  // issue cycle of the last MMA per C

  // statistics
  int mma_issues[$];
  int issues;
  int dones;
  int results;
  int traps;
  int fault_dones;
  int compared_rows;
  int status_reads;
  int status_counts[int];  // STATUS reads by expected count
  int shared_requests;  // requests whose address was also the next row of a younger op

  function new(mxu_ref_model model, mxu_tb_lsu lsu);
    this.model = model;
    this.lsu   = lsu;
    cov        = new(model);
    foreach (last_c_write[n]) last_c_write[n] = -1000;
  endfunction

  function void error(string message);
    errors++;
    if (errors == 1) first_error = message;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function void check_model();
    if (model.errors != model_errors) begin
      model_errors = model.errors;
      error({"model: ", model.last_error});
    end
  endfunction

  // ISSUE
  function void issued(mxu_tb_op op);
    int c = int'(op.u.c_tile);
    issues++;
    if (freeze_cycle >= 0 && cycle > freeze_cycle + 1) begin
      error($sformatf(
            "%s issued during the fault freeze that began in cycle %0d", op.show(), freeze_cycle));
    end

    case (op.u.op)
      OP_MMA: begin
        if (cycle - last_mma_issue < STEPS) begin
          error($sformatf(
                "%s issued %0d cycles after the previous MMA", op.show(), cycle - last_mma_issue));
        end
        last_mma_issue  = cycle;
        last_c_write[c] = cycle;
        mma_issues.push_back(cycle);
      end
      OP_READC: begin
        if (cycle < last_c_write[c] + MMA_TO_C_READABLE) begin
          error($sformatf(
                "%s read C%0d %0d cycles after an MMA on it", op.show(), c, cycle - last_c_write[c]
                ));
        end
      end
      OP_LOAD: begin
        if (int'(op.u.tile) < N_TILES)
          foreach (mem_q[n]) begin
            if (mem_q[n].u.op == OP_STORE) begin
              error($sformatf(
                    "%s issued before the older STORE %s completed", op.show(), mem_q[n].show()));
            end
          end
      end
      OP_STORE: begin
        if (is_c_tile(
                op.u.tile
            ) && cycle < last_c_write[int'(op.u.tile)-N_IN_TILES] + MMA_TO_C_READABLE) begin
          error($sformatf(
                "%s stored C%0d %0d cycles after an MMA on it",
                op.show(),
                int'(op.u.tile) - N_IN_TILES,
                cycle - last_c_write[int'(op.u.tile)-N_IN_TILES]
                ));
        end
        if (int'(op.u.tile) < N_TILES && mem_q.size() > 0) begin
          error($sformatf("%s issued before the older %s completed", op.show(), mem_q[0].show()));
        end
      end
      OP_CSRR, OP_CSRW: begin
        if (mem_q.size() > 0) begin
          error($sformatf("%s issued before the older %s completed", op.show(), mem_q[0].show()));
        end
        if (cycle < last_mma_issue + MMA_TO_C_READABLE) begin
          error($sformatf(
                "%s issued %0d cycles after an MMA, before it completed",
                op.show(),
                cycle - last_mma_issue
                ));
        end
      end
      default: ;
    endcase

    cov.issued(op, cycle);
    model.issued(op.u);
    if (op.is_mem()) begin
      op.next_row    = int'(op.u.row);
      op.open_rows   = 0;
      op.clean_rows  = '0;
      op.fault       = 1'b0;
      op.fault_row   = '0;
      op.fault_cause = '0;
      mem_q.push_back(op);
    end
    if (op.has_result()) result_q.push_back(op);
  endfunction

  // LSU REQUEST
  function string show_request(bit write, addr_t addr);
    if (write) return $sformatf("write at 0x%0h", addr);
    return $sformatf("read at 0x%0h", addr);
  endfunction

  // Every request must be the next row of the oldest LOAD or STORE with rows left.
  function void request(mem_req_t q);
    mxu_tb_op op = null;
    int row;
    bit write;
    addr_t addr;

    if (q.write) check_addr[q.addr] = 1'b1;
    foreach (mem_q[n]) begin
      if (op == null && mem_q[n].next_row < ROWS) op = mem_q[n];
    end
    if (op == null) begin
      error($sformatf(
            "%s request with tag %0d, but no issued LOAD or STORE has rows left",
            show_request(q.write, q.addr),
            q.tag
            ));
      return;
    end

    row   = op.next_row;
    write = op.u.op == OP_STORE;
    addr  = row_addr(op.u, row);
    if (q.write != write || q.addr != addr) begin
      error($sformatf(
            "request order: expected row %0d of %s, %s, seen %s",
            row,
            op.show(),
            show_request(write, addr),
            show_request(q.write, q.addr)
            ));
    end else if (q.write && !write_matches(op, row, q.data)) begin
      error($sformatf(
            "write of row %0d of %s at 0x%0h: data differs from the model", row, op.show(), q.addr));
    end

    foreach (mem_q[n]) begin
      if (mem_q[n] != op && mem_q[n].next_row < ROWS && (mem_q[n].u.op == OP_STORE) == q.write &&
          row_addr(mem_q[n].u, mem_q[n].next_row) == q.addr) begin
        shared_requests++;
        break;
      end
    end

    // A request out of order still takes the expected row, so that one swap gives one
    // pair of errors and the later rows are checked as usual.
    tag_op[q.tag]  = op;
    tag_row[q.tag] = row;
    op.next_row++;
    op.open_rows++;
  endfunction

  function bit write_matches(mxu_tb_op op, int row, row_data_t data);
    row_data_t known;
    row_data_t expected = model.get_row_mask(int'(op.u.tile), row, known);
    return mxu_ref_model::row_matches(expected, known, data);
  endfunction

  // LSU RESPONSE
  function void response(mem_rsp_t r);
    mxu_tb_op op = tag_op[r.tag];
    int row = tag_row[r.tag];
    if (r.fault && freeze_cycle < 0) freeze_cycle = cycle;
    if (op == null) begin
      error($sformatf("response with tag %0d that no request holds", r.tag));
      return;
    end

    tag_op[r.tag] = null;
    op.open_rows--;
    if (!r.fault) op.clean_rows[row] = 1'b1;
    op.last_rsp_cycle = cycle;
    if (r.fault && (!op.fault || row < int'(op.fault_row))) begin
      op.fault       = 1'b1;
      op.fault_row   = row_idx_t'(row);
      op.fault_cause = r.cause;
    end
  endfunction

  // MEMORY DONE
  function void mem_done(mxu_tb_op op, mem_done_t d);
    mem_done_t expected;
    int found = -1;
    dones++;
    foreach (mem_q[n]) begin
      if (mem_q[n] == op) found = n;
    end
    if (op == null || found < 0) begin
      error($sformatf("done report for id %0d, which has no LOAD or STORE in flight", d.id));
      return;
    end

    expected.id    = op.u.id;
    expected.fault = op.fault;
    expected.row   = op.fault ? op.fault_row : '0;
    expected.cause = op.fault ? op.fault_cause : '0;
    if (op.next_row < ROWS || op.open_rows > 0) begin
      error($sformatf(
            "%s reported done with %0d rows not requested and %0d not answered",
            op.show(),
            ROWS - op.next_row,
            op.open_rows
            ));
    end else if (d != expected) begin
      error($sformatf(
            "%s done report fault %0d row %0d cause %0d, expected %0d %0d %0d",
            op.show(),
            d.fault,
            d.row,
            d.cause,
            expected.fault,
            expected.row,
            expected.cause
            ));
    end
    if (op.last_rsp_cycle >= 0 && cycle - op.last_rsp_cycle != 2) begin
      error($sformatf("%s reported done %0d cycles after its last response, expected 2",
                      op.show(), cycle - op.last_rsp_cycle));
    end

    // free the tags of an early report
    foreach (tag_op[t]) if (tag_op[t] == op) tag_op[t] = null;

    if (expected.fault) fault_dones++;
    cov.mem_done(op, expected);
    model.mem_done(expected);
    mem_q.delete(found);
  endfunction
  // TRAP
  function void trap(id_t id);
    traps++;
    if (mem_q.size() > 0) begin
      error($sformatf("trap while %s is outstanding", mem_q[0].show()));
    end
    if (trap_open) error("second trap before the core's flush");
    void'(model.trap(id));
    trap_open = 1'b1;
  endfunction

  function void accepted();
    model.accepted();
  endfunction

  function void cycle_end();
    model.cycle_end();
  endfunction

  function void flushed();
    model.flushed();
    if (trap_open) begin
      trap_open    = 1'b0;
      freeze_cycle = -1;
    end
  endfunction

  // RESULT PORT
  function mxu_tb_op result(bit valid, result_t r);
    mxu_tb_op op;
    while (result_q.size() > 0 && result_q[0].issue_cycle + ISSUE_TO_RESULT < cycle) begin
      result_t dropped;
      error($sformatf("no result for %s in cycle %0d", result_q[0].show(),
                      result_q[0].issue_cycle + ISSUE_TO_RESULT));
      void'(model.pop_result(dropped));
      void'(result_q.pop_front());
    end
    if (!valid) return null;

    if (result_q.size() == 0 || result_q[0].issue_cycle + ISSUE_TO_RESULT != cycle) begin
      error($sformatf("result with id %0d that no READC or CSRR expects", r.id));
      return null;
    end
    op = result_q.pop_front();
    results++;
    begin
      result_t   expected;
      row_data_t known;
      if (!model.pop_result_mask(expected, known)) error("model holds no result");
      if (r.id != op.u.id) begin
        error($sformatf("result id %0d, expected %0d for %s", r.id, op.u.id, op.show()));
      end else if (op.u.op == OP_CSRR && op.u.csr_addr == CSR_STATUS) begin
        compare_status(op, expected.data, r.data);
      end else if (!mxu_ref_model::row_matches(expected.data, known, r.data)) begin
        error($sformatf(
              "%s result differs from the model: got %0h expected %0h known %0h",
              op.show(),
              r.data[127:0],
              expected.data[127:0],
              known[127:0]
              ));
      end
    end
    return op;
  endfunction

  // Every bit of a STATUS read is compared, whatever the model marks as known.
  function void compare_status(mxu_tb_op op, row_data_t expected, row_data_t seen);
    int busy = mxu_ref_pkg::STATUS_BUSY;
    int freeze = mxu_ref_pkg::STATUS_FREEZE;
    int count = int'(expected[mxu_ref_pkg::STATUS_COUNT_W-1:0]);
    string upper = "";
    status_reads++;
    status_counts[count]++;
    if (seen == expected) return;
    if (seen[ROW_W-1:CSR_W] != '0) upper = " with upper bits set";
    error($sformatf(
          "%s STATUS read 0x%08h%s (count %0d busy %0d freeze %0d), expected 0x%08h (count %0d busy %0d freeze %0d)",
          op.show(),
          seen[CSR_W-1:0],
          upper,
          seen[mxu_ref_pkg::STATUS_COUNT_W-1:0],
          seen[busy],
          seen[freeze],
          expected[CSR_W-1:0],
          count,
          expected[busy],
          expected[freeze]
          ));
  endfunction

  // IDLE
  function void idle_check(bit idle, bit issued_now, int queued);
    if (!idle) return;
    if (queued > 0) error($sformatf("o_idle with %0d queued ops", queued));
    if (issued_now) error("o_idle in an issue cycle");
    if (mem_q.size() > 0) error($sformatf("o_idle while %s is in flight", mem_q[0].show()));
    if (cycle <= last_mma_issue + MMA_TO_C_READABLE - 1) begin
      error($sformatf("o_idle %0d cycles after an MMA issued", cycle - last_mma_issue));
    end
    if (model.trap_pending() && !trap_open) error("o_idle with a trap pending");
  endfunction

  function bit quiet();
    return mem_q.size() == 0 && result_q.size() == 0;
  endfunction

  // A STORE cut by reset leaves the rows that the LSU took and answered, and every row
  // of it is compared at the end, those that it never sent with their old bytes.
  function void reset();
    foreach (mem_q[n]) begin
      mxu_tb_op op = mem_q[n];
      logic [ROWS-1:0] sent = '0;
      if (op.u.op != OP_STORE) continue;
      for (int r = int'(op.u.row); r < op.next_row; r++) sent[r] = 1'b1;
      model.cut_store(op.u.id, op.clean_rows, sent);
      for (int r = int'(op.u.row); r < ROWS; r++) check_addr[row_addr(op.u, r)] = 1'b1;
    end
    mem_q.delete();
    result_q.delete();
    foreach (tag_op[t]) tag_op[t] = null;
    freeze_cycle   = -1;
    trap_open      = 1'b0;
    last_mma_issue = -1000;
    foreach (last_c_write[n]) last_c_write[n] = -1000;
    model.reset();
  endfunction

  // FINAL MEMORY
  function void compare_memory();
    int rows = 0;
    foreach (check_addr[a]) begin
      row_data_t known;
      row_data_t expected = model.mem_read_mask(a, known);
      row_data_t seen = lsu.read_row(a);
      if (known == '0) continue;
      rows++;
      if (!mxu_ref_model::row_matches(expected, known, seen)) begin
        error($sformatf("memory at 0x%0h differs from the model", a));
      end
    end
    compared_rows = rows;
  endfunction
endclass
