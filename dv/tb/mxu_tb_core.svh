class mxu_tb_core;
  mxu_tb_cfg cfg;
  prog_t prog_q[$];
  prog_t reset_q[$];  // offered from the next reset on
  mxu_tb_op offer;  // offered in the driven cycle
  mxu_tb_op pending_q[$];  // accepted and not reported issued
  mxu_tb_op live[id_t];  // every id in use
  bit discarded[id_t];  // ids dropped by a flush and not reused since
  mxu_tb_op faulted_q[$];  // faulted memory ops since the last trap, issue order
  int replay_numbers[$];  // program numbers re-sent at the last trap flush
  bit trap_seen;
  int flush_at = -1;  // cycle of the next planned flush
  bit hold;  // the test holds the program back
  bit prompt_after_reset;  // offer the first op after a reset without a drawn gap
  bit prompt;  // set by a reset until the next offer
  bit no_flush;  // the env suppresses a drawn flush in the driven cycle
  int overrides;  // offers or flushes that the draw alone would have changed
  int numbers;
  id_t next_id;

  // drive for the next cycle
  bit valid;
  uop_t uop;
  bit flush;

  // statistics
  int flushes;
  int trap_flushes;
  int resent;

  function new(mxu_tb_cfg cfg);
    this.cfg = cfg;
    next_id  = id_t'($urandom);
  endfunction

  function void push(uop_t u);
    prog_t p;
    p.u      = u;
    p.number = numbers++;
    prog_q.push_back(p);
  endfunction

  // The program that follows the next reset, so that its first op can be offered in the
  // reset's last cycle even when the reset lasts one cycle.
  function void push_after_reset(uop_t u);
    prog_t p;
    p.u      = u;
    p.number = numbers++;
    reset_q.push_back(p);
  endfunction

  function id_t alloc_id();
    while (live.exists(next_id)) next_id++;
    alloc_id = next_id;
    discarded.delete(next_id);
    next_id++;
  endfunction

  function void retire(mxu_tb_op op);
    if (live.exists(op.u.id) && live[op.u.id] == op) live.delete(op.u.id);
  endfunction

  function void plan(int next_cycle);
    flush = 1'b0;
    if (flush_at >= 0 && next_cycle >= flush_at) begin
      flush    = 1'b1;
      flush_at = -1;
    end else if (cfg.flush_per_mille > 0 && $urandom_range(999, 0) < cfg.flush_per_mille) begin
      flush = 1'b1;
      if (no_flush) begin
        flush = 1'b0;
        overrides++;
      end
    end

    // The gap is drawn even when the prompt overrides it, so the draws stay the same.
    if (offer == null && !hold && prog_q.size() > 0) begin
      bit gap = $urandom_range(99, 0) < cfg.gap_pct;
      if (gap && prompt) overrides++;
      if (!gap || prompt) begin
        prog_t p = prog_q.pop_front();
        offer = new(p.u, p.number);
        offer.u.id = alloc_id();
        live[offer.u.id] = offer;
        prompt = 1'b0;
      end
    end
    valid = (offer != null);
    if (valid) uop = offer.u;
  endfunction

  function void accepted(int cycle);
    offer.accept_cycle = cycle;
    pending_q.push_back(offer);
    offer = null;
  endfunction

  // Returns the op at the head of the queue when it carries this id
  function mxu_tb_op issued(id_t id, int cycle);
    mxu_tb_op op;
    if (pending_q.size() == 0 || pending_q[0].u.id != id) return null;
    op = pending_q.pop_front();
    op.issued = 1'b1;
    op.issue_cycle = cycle;
    if (!op.is_mem() && !op.has_result()) retire(op);
    return op;
  endfunction

  function void mem_done(mxu_tb_op op);
    int slot = faulted_q.size();
    op.done = 1'b1;
    retire(op);
    if (!op.fault) return;
    for (int n = faulted_q.size() - 1; n >= 0; n--) begin
      if (faulted_q[n].issue_cycle > op.issue_cycle) slot = n;
    end
    faulted_q.insert(slot, op);
  endfunction

  function void trap(int cycle);
    trap_seen = 1'b1;
    flush_at  = cycle + $urandom_range(cfg.trap_flush_max, 1);
  endfunction

  // A flush after the trap re-sends the faulted ops from their restart rows,
  // oldest first, and then every op that did not issue.
  function void flushed(int cycle);
    prog_t back[$];
    flushes++;
    if (trap_seen) begin
      replay_numbers.delete();
      foreach (faulted_q[n]) begin
        prog_t p;
        p.u      = faulted_q[n].u;
        p.u.row  = faulted_q[n].fault_row;
        p.number = faulted_q[n].number;
        back.push_back(p);
        replay_numbers.push_back(p.number);
      end
      faulted_q.delete();
      trap_seen = 1'b0;
      flush_at  = -1;
      trap_flushes++;
    end
    foreach (pending_q[n]) begin
      prog_t p;
      p.u      = pending_q[n].u;
      p.number = pending_q[n].number;
      back.push_back(p);
      live.delete(p.u.id);
      discarded[p.u.id] = 1'b1;
    end
    if (offer != null) begin
      prog_t p;
      p.u      = offer.u;
      p.number = offer.number;
      back.push_back(p);
      live.delete(p.u.id);
      discarded[p.u.id] = 1'b1;
      offer = null;
    end
    resent += back.size();
    pending_q.delete();
    prog_q = {back, prog_q};
  endfunction

  function void reset();
    prog_q = reset_q;
    reset_q.delete();
    pending_q.delete();
    live.delete();
    discarded.delete();
    faulted_q.delete();
    offer     = null;
    prompt    = prompt_after_reset;
    trap_seen = 1'b0;
    flush_at  = -1;
    valid     = 1'b0;
    flush     = 1'b0;
  endfunction

  function bit quiet();
    return prog_q.size() == 0 && offer == null && pending_q.size() == 0 && live.size() == 0 &&
        faulted_q.size() == 0 && !trap_seen && flush_at < 0;
  endfunction
endclass
