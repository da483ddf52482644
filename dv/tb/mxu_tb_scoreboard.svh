localparam int SB_SLOTS = 8;  // memory ops in flight, twice the contexts
localparam int SEARCH_LIMIT = 100000;  // state steps per port event

typedef enum int {
  REQ_EV_ISSUE,
  REQ_EV_REQUEST,
  REQ_EV_RESPONSE,
  REQ_EV_DONE
} req_event_e;

// A port event that bears on which op and row each LSU request belongs to
class mxu_tb_req_event;
  req_event_e kind;
  int slot;  // issue and done
  int row;  // start row of an issue
  mem_req_t q;
  mem_rsp_t r;
  mem_done_t d;
  mxu_tb_op ops[SB_SLOTS];  // ops in flight at a request
  bit data_ok[SB_SLOTS][ROWS];  // write data equals the model's row
endclass

// Request tracking state: progress and faults of each op, owner of each tag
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
  mxu_tb_req_state base;  // state before the first logged event
  mxu_tb_req_event log[$];  // events since the memory port was last empty
  mxu_tb_req_state path[$];  // state after each logged event
  int choice[$];  // candidate taken at each logged request
  bit dead_end[string];  // states from which the rest of the log cannot be met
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
    restart_log();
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
        mxu_tb_req_event e = new();
        e.kind = REQ_EV_ISSUE;
        e.slot = slot;
        e.row = int'(op.u.row);
        slot_op[slot] = op;
        void'(extend(e));
      end
      op.next_row = int'(op.u.row);
      mem_q.push_back(op);
    end
    if (op.has_result()) result_q.push_back(op);
  endfunction

  // REQUEST ORDER
  // Rows of one op go out in increasing order from its start row, and the interface
  // leaves the order between ops free. A request that is the next row of two ops
  // has two readings. We keep one reading of the whole log that meets every event
  // (the oldest op first where there is a choice) and search the other choices only
  // when a later event contradicts it.
  function mxu_tb_req_state now();
    return path.size() > 0 ? path[$] : base;
  endfunction

  function void restart_log();
    base = new();
    log.delete();
    path.delete();
    choice.delete();
    dead_end.delete();
  endfunction

  // Slots that can own the request in this state, oldest op first
  function void candidates(mxu_tb_req_state state, mxu_tb_req_event e, output int slots[$]);
    slots.delete();
    foreach (e.ops[s]) begin
      int row = state.next_row[s];
      if (e.ops[s] == null || row >= ROWS || (e.ops[s].u.op == OP_STORE) != e.q.write) continue;
      if (row_addr(e.ops[s].u, row) != e.q.addr || (e.q.write && !e.data_ok[s][row])) continue;
      slots.push_back(s);
    end
    slots.sort() with (e.ops[item].issue_cycle);
  endfunction

  function int options(mxu_tb_req_state state, mxu_tb_req_event e);
    int slots[$];
    if (e.kind != REQ_EV_REQUEST) return 1;
    candidates(state, e, slots);
    return slots.size();
  endfunction

  // The state after the event with the given choice, or null if the event contradicts it
  function mxu_tb_req_state apply(mxu_tb_req_state state, mxu_tb_req_event e, int pick);
    mxu_tb_req_state next;
    case (e.kind)
      REQ_EV_ISSUE: begin
        next = state.copy();
        next.start(e.slot, e.row);
      end
      REQ_EV_REQUEST: begin
        int slots[$];
        int s;
        candidates(state, e, slots);
        if (pick >= slots.size()) return null;
        s    = slots[pick];
        next = state.copy();
        next.tag_slot[e.q.tag] = s;
        next.tag_row[e.q.tag] = next.next_row[s];
        next.next_row[s]++;
        next.open_rows[s]++;
      end
      REQ_EV_RESPONSE: begin
        int s = state.tag_slot[e.r.tag];
        int row = state.tag_row[e.r.tag];
        if (s < 0) return null;
        next = state.copy();
        next.tag_slot[e.r.tag] = -1;
        next.open_rows[s]--;
        if (e.r.fault && (!next.fault[s] || row < next.fault_row[s])) begin
          next.fault_row[s]   = row;
          next.fault_cause[s] = e.r.cause;
        end
        if (e.r.fault) next.fault[s] = 1'b1;
      end
      REQ_EV_DONE: begin
        if (state.next_row[e.slot] != ROWS || state.open_rows[e.slot] != 0) return null;
        if (done_report(e.d.id, state, e.slot) != e.d) return null;
        next = state.copy();
        next.start(e.slot, ROWS);
      end
      default: ;
    endcase
    return next;
  endfunction

  // Appends the event and finds a reading of the log that meets it. Returns 0, with
  // the log unchanged, when no reading does.
  function bit extend(mxu_tb_req_event e);
    mxu_tb_req_state kept_path[$] = path;
    int kept_choice[$] = choice;
    int last;
    int k;
    int pick = 0;
    int steps = 0;

    log.push_back(e);
    last = log.size() - 1;
    k    = last;
    while (k <= last) begin
      mxu_tb_req_state state = (k == 0) ? base : path[k-1];
      mxu_tb_req_state next = null;
      int count = options(state, log[k]);
      for (; pick < count && next == null; pick++) begin
        steps++;
        next = apply(state, log[k], pick);
        if (next != null && k < last && dead_end.exists($sformatf("%0d %s", k + 1, next.key())))
          next = null;
      end
      if (steps > SEARCH_LIMIT) begin
        error($sformatf("request order undecided after %0d steps at event %0d", steps, last));
        next = null;
        k    = -1;
      end
      if (next != null) begin
        if (k < path.size()) begin
          path[k]   = next;
          choice[k] = pick - 1;
        end else begin
          path.push_back(next);
          choice.push_back(pick - 1);
        end
        k++;
        pick = 0;
      end else if (k <= 0) begin
        break;
      end else begin
        dead_end[$sformatf("%0d %s", k, state.key())] = 1'b1;
        k--;
        pick = choice[k] + 1;
      end
    end

    if (k > last) begin
      if (options((last == 0) ? base : path[last-1], e) > 1) shared_requests++;
      sync_ops();
      return 1'b1;
    end
    void'(log.pop_back());
    path   = kept_path;
    choice = kept_choice;
    return 1'b0;
  endfunction

  // Adds an event that no reading meets, so that checking can go on
  function void force_event(mxu_tb_req_event e, mxu_tb_req_state next);
    log.push_back(e);
    path.push_back(next);
    choice.push_back(0);
    sync_ops();
  endfunction

  function void sync_ops();
    mxu_tb_req_state state = now();
    foreach (slot_op[s]) begin
      if (slot_op[s] == null) continue;
      slot_op[s].next_row  = state.next_row[s];
      slot_op[s].open_rows = state.open_rows[s];
    end
  endfunction

  // LSU REQUEST
  function void request(mem_req_t q);
    mxu_tb_req_event e = new();
    mxu_tb_req_state state = now();
    bit address_hit = 1'b0;
    e.kind = REQ_EV_REQUEST;
    e.q    = q;
    e.ops  = slot_op;
    if (q.write) check_addr[q.addr] = 1'b1;
    foreach (slot_op[s]) begin
      if (slot_op[s] == null || (slot_op[s].u.op == OP_STORE) != q.write) continue;
      for (int row = int'(slot_op[s].u.row); row < ROWS; row++) begin
        if (row_addr(slot_op[s].u, row) != q.addr) continue;
        e.data_ok[s][row] = !q.write || write_matches(slot_op[s], row, q.data);
        if (row == state.next_row[s]) address_hit = 1'b1;
      end
    end
    if (extend(e)) return;

    if (address_hit && q.write) begin
      error($sformatf("write request at 0x%0h: data differs from the model", q.addr));
    end else begin
      error($sformatf(
            "%s request at 0x%0h is not the next row of an issued LOAD or STORE",
            q.write ? "write" : "read",
            q.addr
            ));
    end
  endfunction

  function bit write_matches(mxu_tb_op op, int row, row_data_t data);
    row_data_t known;
    row_data_t expected = model.get_row_mask(int'(op.u.tile), row, known);
    return mxu_ref_model::row_matches(expected, known, data);
  endfunction

  // LSU RESPONSE
  function void response(mem_rsp_t r);
    mxu_tb_req_event e = new();
    mxu_tb_req_state state = now();
    e.kind = REQ_EV_RESPONSE;
    e.r    = r;
    if (r.fault && freeze_cycle < 0) freeze_cycle = cycle;
    if (state.tag_slot[r.tag] >= 0) slot_op[state.tag_slot[r.tag]].last_rsp_cycle = cycle;
    if (!extend(e)) error($sformatf("response with tag %0d that no request holds", r.tag));
  endfunction

  // MEMORY DONE
  function void mem_done(mxu_tb_op op, mem_done_t d);
    mxu_tb_req_event e = new();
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

    e.kind = REQ_EV_DONE;
    e.slot = slot;
    e.d    = d;
    if (extend(e)) begin
      expected = d;
    end else begin
      mxu_tb_req_state state = now();
      mxu_tb_req_state next = state.copy();
      expected = done_report(op.u.id, state, slot);
      if (state.next_row[slot] < ROWS || state.open_rows[slot] > 0) begin
        error($sformatf(
              "%s reported done with %0d rows not requested and %0d not answered",
              op.show(),
              ROWS - state.next_row[slot],
              state.open_rows[slot]
              ));
      end else begin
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
      next.start(slot, ROWS);
      foreach (next.tag_slot[t]) if (next.tag_slot[t] == slot) next.tag_slot[t] = -1;
      force_event(e, next);
    end

    op.fault       = expected.fault;
    op.fault_row   = expected.row;
    op.fault_cause = expected.cause;
    slot_op[slot]  = null;
    if (expected.fault) fault_dones++;
    cov.mem_done(op, expected);
    model.mem_done(expected);
    mem_q.delete(found);

    // With nothing in flight every reading agrees, so the log starts again.
    if (mem_q.size() == 0) begin
      mxu_tb_req_state last = now();
      bit idle = 1'b1;
      foreach (last.tag_slot[t]) if (last.tag_slot[t] >= 0) idle = 1'b0;
      if (idle) begin
        restart_log();
        base = last;
      end
    end
  endfunction

  function mem_done_t done_report(id_t id, mxu_tb_req_state state, int slot);
    done_report.id    = id;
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
    restart_log();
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
