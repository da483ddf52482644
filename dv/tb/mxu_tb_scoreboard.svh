localparam int SB_SLOTS = 8;  // memory ops in flight, twice the contexts
localparam int MAX_READINGS = 1024;

// One reading of the LSU requests seen so far. Rows of different in-flight ops may
// interleave in any order, so a request whose address is the next row of two ops
// keeps one reading for each until later requests, responses or done reports
// rule all but one out.
class mxu_tb_req_state;
  int next_row[SB_SLOTS];
  int open_rows[SB_SLOTS];
  bit fault[SB_SLOTS];
  int fault_row[SB_SLOTS];
  cause_t fault_cause[SB_SLOTS];
  int tag_slot[N_TAGS];  // -1 when the tag is free
  int tag_row[N_TAGS];

  function new();
    foreach (tag_slot[n]) tag_slot[n] = -1;
  endfunction

  function mxu_tb_req_state copy();
    copy             = new();
    copy.next_row    = next_row;
    copy.open_rows   = open_rows;
    copy.fault       = fault;
    copy.fault_row   = fault_row;
    copy.fault_cause = fault_cause;
    copy.tag_slot    = tag_slot;
    copy.tag_row     = tag_row;
  endfunction

  function void start(int slot, int row);
    next_row[slot]    = row;
    open_rows[slot]   = 0;
    fault[slot]       = 1'b0;
    fault_row[slot]   = 0;
    fault_cause[slot] = '0;
  endfunction

  function string key();
    key = "";
    foreach (next_row[n]) begin
      key = {
        key,
        $sformatf(
            "%0d.%0d.%0d.%0d.%0d ",
            next_row[n],
            open_rows[n],
            fault[n],
            fault_row[n],
            fault_cause[n]
        )
      };
    end
    foreach (tag_slot[n]) begin
      if (tag_slot[n] >= 0) key = {key, $sformatf("%0d:%0d.%0d ", n, tag_slot[n], tag_row[n])};
    end
  endfunction
endclass

class mxu_tb_scoreboard;
  mxu_ref_model model;
  mxu_tb_lsu lsu;
  int cycle;
  int errors;
  string first_error = "";
  int model_errors;

  mxu_tb_op result_q[$];  // READC and CSRR, due one cycle after issue
  mxu_tb_op mem_q[$];  // issued memory ops without a done report
  mxu_tb_cov cov;
  mxu_tb_op slot_op[SB_SLOTS];
  mxu_tb_req_state readings[$];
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
  int shared_requests;  // requests that were the next row of two ops

  function new(mxu_ref_model model, mxu_tb_lsu lsu);
    this.model = model;
    this.lsu   = lsu;
    cov        = new(model);
    foreach (last_c_write[n]) last_c_write[n] = -1000;
    reset_readings();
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
        if (cycle < last_c_write[c] + SLOT_VISIBLE) begin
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
            ) && cycle < last_c_write[int'(op.u.tile)-N_IN_TILES] + SLOT_VISIBLE) begin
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
        if (cycle <= last_mma_issue + SLOT_VISIBLE - 2) begin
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
      int slot = -1;
      foreach (slot_op[n]) if (slot < 0 && slot_op[n] == null) slot = n;
      if (slot < 0) begin
        error($sformatf("%s issued with %0d memory ops in flight", op.show(), SB_SLOTS));
      end else begin
        slot_op[slot] = op;
        foreach (readings[n]) readings[n].start(slot, int'(op.u.row));
      end
      op.next_row = int'(op.u.row);
      mem_q.push_back(op);
    end
    if (op.has_result()) result_q.push_back(op);
  endfunction

  // LSU REQUEST
  // Rows of one op go out in increasing order from its start row. The interface
  // leaves the order between ops free, so every op whose next row has the
  // address is a candidate.
  function void request(mem_req_t q);
    mxu_tb_req_state matched[$];
    mxu_tb_req_state address_only[$];
    if (q.write) check_addr[q.addr] = 1'b1;
    foreach (readings[h]) begin
      foreach (slot_op[s]) begin
        mxu_tb_op op = slot_op[s];
        int row = readings[h].next_row[s];
        mxu_tb_req_state next;
        if (op == null || row >= ROWS || (op.u.op == OP_STORE) != q.write) continue;
        if (row_addr(op.u, row) != q.addr) continue;
        next = readings[h].copy();
        next.tag_slot[q.tag] = s;
        next.tag_row[q.tag] = row;
        next.next_row[s]++;
        next.open_rows[s]++;
        if (!q.write || write_matches(op, row, q.data)) matched.push_back(next);
        else address_only.push_back(next);
      end
    end

    if (matched.size() == 0 && address_only.size() > 0) begin
      error($sformatf("write request at 0x%0h: data differs from the model", q.addr));
      matched = address_only;
    end
    if (matched.size() == 0) begin
      error($sformatf(
            "%s request at 0x%0h is not the next row of an issued LOAD or STORE",
            q.write ? "write" : "read",
            q.addr
            ));
      return;
    end
    if (matched.size() > readings.size()) shared_requests++;
    take_readings(matched, $sformatf("request at 0x%0h", q.addr));
  endfunction

  // Keeps the distinct readings, within the limit
  function void take_readings(mxu_tb_req_state next_q[$], string event_name);
    readings.delete();
    if (next_q.size() == 1) begin
      readings.push_back(next_q[0]);
    end else begin
      bit seen[string];
      foreach (next_q[h]) begin
        string key = next_q[h].key();
        if (!seen.exists(key)) begin
          seen[key] = 1'b1;
          readings.push_back(next_q[h]);
        end
      end
    end
    if (readings.size() > MAX_READINGS) begin
      error($sformatf(
            "%s leaves %0d readings of the request order, more than %0d",
            event_name,
            readings.size(),
            MAX_READINGS
            ));
      readings = readings[0:MAX_READINGS-1];
    end
    foreach (slot_op[s]) begin
      if (slot_op[s] == null) continue;
      slot_op[s].next_row  = readings[0].next_row[s];
      slot_op[s].open_rows = readings[0].open_rows[s];
    end
  endfunction

  function void reset_readings();
    mxu_tb_req_state fresh = new();
    readings.delete();
    readings.push_back(fresh);
  endfunction

  function bit write_matches(mxu_tb_op op, int row, row_data_t data);
    row_data_t known;
    row_data_t expected = model.get_row_mask(int'(op.u.tile), row, known);
    return mxu_ref_model::row_matches(expected, known, data);
  endfunction

  // LSU RESPONSE
  function void response(mem_rsp_t r);
    mxu_tb_req_state next_q[$];
    if (r.fault && freeze_cycle < 0) freeze_cycle = cycle;
    foreach (readings[h]) begin
      mxu_tb_req_state next;
      int s = readings[h].tag_slot[r.tag];
      int row = readings[h].tag_row[r.tag];
      if (s < 0) continue;
      next = readings[h].copy();
      next.tag_slot[r.tag] = -1;
      next.open_rows[s]--;
      if (r.fault && (!next.fault[s] || row < next.fault_row[s])) begin
        next.fault_row[s]   = row;
        next.fault_cause[s] = r.cause;
      end
      if (r.fault) next.fault[s] = 1'b1;
      slot_op[s].last_rsp_cycle = cycle;
      next_q.push_back(next);
    end
    if (next_q.size() == 0) begin
      error($sformatf("response with tag %0d that no request holds", r.tag));
      return;
    end
    take_readings(next_q, $sformatf("response with tag %0d", r.tag));
  endfunction

  // MEMORY DONE
  function void mem_done(mxu_tb_op op, mem_done_t d);
    mxu_tb_req_state next_q[$];
    mem_done_t expected;
    int found = -1;
    int slot = -1;
    dones++;
    foreach (mem_q[n]) begin
      if (mem_q[n] == op) found = n;
    end
    foreach (slot_op[s]) begin
      if (op != null && slot_op[s] == op) slot = s;
    end
    if (op == null || found < 0 || slot < 0) begin
      error($sformatf("done report for id %0d, which has no LOAD or STORE in flight", d.id));
      return;
    end

    foreach (readings[h]) begin
      if (readings[h].next_row[slot] == ROWS && readings[h].open_rows[slot] == 0 && done_report(
              op, readings[h], slot
          ) == d) begin
        next_q.push_back(readings[h]);
      end
    end
    if (next_q.size() == 0) begin
      mxu_tb_req_state first = readings[0];
      if (first.next_row[slot] < ROWS || first.open_rows[slot] > 0) begin
        error($sformatf(
              "%s reported done with %0d rows not requested and %0d not answered",
              op.show(),
              ROWS - first.next_row[slot],
              first.open_rows[slot]
              ));
      end else begin
        expected = done_report(op, first, slot);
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
      next_q = readings;
    end

    // The op leaves every reading, and readings that differed only in it merge.
    expected       = done_report(op, next_q[0], slot);
    op.fault       = expected.fault;
    op.fault_row   = expected.row;
    op.fault_cause = expected.cause;
    slot_op[slot]  = null;
    foreach (next_q[h]) begin
      next_q[h].start(slot, ROWS);
      foreach (next_q[h].tag_slot[t]) begin
        if (next_q[h].tag_slot[t] == slot) next_q[h].tag_slot[t] = -1;
      end
    end
    take_readings(next_q, $sformatf("done report of %s", op.show()));
    if (expected.fault) fault_dones++;
    cov.mem_done(op, expected);
    model.mem_done(expected);
    mem_q.delete(found);
  endfunction

  function mem_done_t done_report(mxu_tb_op op, mxu_tb_req_state state, int slot);
    done_report.id    = op.u.id;
    done_report.fault = state.fault[slot];
    done_report.row   = state.fault[slot] ? row_idx_t'(state.fault_row[slot]) : '0;
    done_report.cause = state.fault[slot] ? state.fault_cause[slot] : '0;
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

  function void flushed();
    if (trap_open) begin
      trap_open    = 1'b0;
      freeze_cycle = -1;
    end
  endfunction

  // RESULT PORT
  function mxu_tb_op result(bit valid, result_t r);
    mxu_tb_op op;
    while (result_q.size() > 0 && result_q[0].issue_cycle + SLOT_RESULT < cycle) begin
      result_t dropped;
      error(
          $sformatf(
          "no result for %s in cycle %0d", result_q[0].show(), result_q[0].issue_cycle + SLOT_RESULT
          ));
      void'(model.pop_result(dropped));
      void'(result_q.pop_front());
    end
    if (!valid) return null;

    if (result_q.size() == 0 || result_q[0].issue_cycle + SLOT_RESULT != cycle) begin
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

  // IDLE
  function void idle_check(bit idle, bit issued_now, int queued);
    if (!idle) return;
    if (queued > 0) error($sformatf("o_idle with %0d queued ops", queued));
    if (issued_now) error("o_idle in an issue cycle");
    if (mem_q.size() > 0) error($sformatf("o_idle while %s is in flight", mem_q[0].show()));
    if (cycle <= last_mma_issue + SLOT_VISIBLE - 1) begin
      error($sformatf("o_idle %0d cycles after an MMA issued", cycle - last_mma_issue));
    end
    if (model.trap_pending() && !trap_open) error("o_idle with a trap pending");
  endfunction

  function bit quiet();
    return mem_q.size() == 0 && result_q.size() == 0;
  endfunction

  function void reset();
    mem_q.delete();
    result_q.delete();
    foreach (slot_op[n]) slot_op[n] = null;
    reset_readings();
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
