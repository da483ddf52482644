// One faulted LOAD or STORE, from its done report until its replay reports done.
class mxu_tb_replay_watch;
  int number;  // program number, which the replay keeps
  mxu_tb_op op;  // the faulted issue, then its replay
  bit resent;  // the core re-sent it at the flush after the trap
  bit replaying;  // the replay issued and has not reported done

  function new(mxu_tb_op op);
    this.op     = op;
    this.number = op.number;
  endfunction
endclass

// PORT RULES
// Issue and ready rules of the interface that the scoreboard does not check. The environment
// steps them in every cycle of every test, and each rule counts the cases it met, so a test
// can show that its checks ran.
class mxu_tb_rules;
  mxu_tb_env env;
  int last_mma = -1000;
  int last_read[N_IN_TILES];  // issue of the last MMA reading the tile
  mxu_tb_op stores[$];  // issued STOREs, oldest first
  mxu_tb_op history[$];  // issued ops since the oldest memory op in flight
  mxu_tb_replay_watch watches[$];  // faulted ops whose replay has not reported done
  mxu_tb_op replayed[$];  // the last replays that reported done
  int trap_flushes;  // trap flushes of the core already handled
  int prev_queued;  // ops queued at the start of the cycle
  bit prev_out;  // out of reset in the cycle before
  bit last_rst_n;
  int seen[string];

  function new(mxu_tb_env env);
    this.env = env;
    foreach (last_read[t]) last_read[t] = -1000;
  endfunction

  function void fail(string message);
    env.error(message);
  endfunction

  function void note(string what);
    if (seen.exists(what)) seen[what]++;
    else seen[what] = 1;
  endfunction

  function int count(string what);
    return seen.exists(what) ? seen[what] : 0;
  endfunction

  function void report();
    foreach (seen[what]) $display("rule case %s: %0d", what, seen[what]);
  endfunction

  // The replay rule on fixed pairs, since a unit that keeps it never gives the rule a case
  function void expect_conflict(uop_t faulted, uop_t younger, bit conflict);
    mxu_tb_op f = new(faulted, -1);
    mxu_tb_op x = new(younger, -1);
    string why = replay_conflict(f, x);
    if ((why != "") != conflict) begin
      fail($sformatf("replay rule self-check: %s behind a faulted %s of tile %0d gives \"%s\"",
                     younger.op.name(), faulted.op.name(), faulted.tile, why));
    end
  endfunction

  function void self_check();
    uop_t load_in = mk_load(3, '0);
    uop_t load_c = mk_load(N_IN_TILES + 1, '0);
    uop_t load_c_late = mk_load(N_IN_TILES + 1, '0, 64, 9);
    uop_t store_in = mk_store(4, '0);
    uop_t store_c = mk_store(N_IN_TILES + 2, '0);
    expect_conflict(load_in, mk_store(5, '0), 1'b1);
    expect_conflict(load_in, mk_mma(0, 3, 1, FMT_INT8), 1'b1);
    expect_conflict(load_in, mk_load(3, '0), 1'b1);
    expect_conflict(load_in, mk_readc(3, 0), 1'b0);
    expect_conflict(load_in, mk_load(7, '0), 1'b0);
    expect_conflict(load_in, mk_mma(1, 0, 1, FMT_INT8), 1'b0);
    expect_conflict(load_in, mk_store(13, '0), 1'b0);
    expect_conflict(load_c, mk_zero(1), 1'b1);
    expect_conflict(load_c, mk_readc(1, 5), 1'b1);
    expect_conflict(load_c, mk_mma(1, 0, 1, FMT_E4M3), 1'b1);
    expect_conflict(load_c, mk_readc(2, 5), 1'b0);
    expect_conflict(load_c_late, mk_readc(1, 9), 1'b1);
    expect_conflict(load_c_late, mk_readc(1, 8), 1'b0);
    expect_conflict(store_in, mk_load(6, '0), 1'b1);
    expect_conflict(store_in, mk_store(5, '0), 1'b1);
    expect_conflict(store_in, mk_mma(0, 4, 1, FMT_INT8), 1'b0);
    expect_conflict(store_c, mk_mma(2, 0, 1, FMT_INT4), 1'b1);
    expect_conflict(store_c, mk_zero(2), 1'b1);
    expect_conflict(store_c, mk_readc(2, 0), 1'b0);
    expect_conflict(store_c, mk_zero(3), 1'b0);
  endfunction

  // Called by the environment at the end of every cycle, after the models took its events
  function void step();
    bit out = last_rst_n;
    last_rst_n = env.rst_n;
    if (!out) begin
      prev_out = 1'b0;
      stores.delete();
      history.delete();
      watches.delete();
      replayed.delete();
      trap_flushes = env.core.trap_flushes;
      last_mma = -1000;
      foreach (last_read[t]) last_read[t] = -1000;
      return;
    end
    if (prev_out) port_checks();
    replay_reports();
    if (env.s_issued_op != null) issue_checks(env.s_issued_op);
    if (env.core.trap_flushes != trap_flushes) replays_sent();
    trim_history();
    prev_queued = env.model.queue_count();
    prev_out    = 1'b1;
  endfunction

  // READY, QUEUE EDGES AND CONTEXTS
  function void port_checks();
    if (!env.s_ready) begin
      if (prev_queued < QUEUE_MICRO_OPS) begin
        fail($sformatf("o_uop_ready low with %0d ops queued at the start of the cycle",
                       prev_queued));
      end else begin
        note("ready low with the queue full");
      end
    end
    if (prev_queued == QUEUE_MICRO_OPS - 1 && env.s_accepted && !env.s_issued_valid)
      note("queue becomes full");
    if (prev_queued == QUEUE_MICRO_OPS && env.s_issued_valid) note("head issues from a full queue");
    if (prev_queued == 1 && env.s_issued_valid && env.s_accepted)
      note("accept as the queue empties");
    if (prev_queued == 0 && env.s_accepted) note("accept into an empty queue");
    if (env.sb.mem_q.size() > MEM_IN_FLIGHT) begin
      fail($sformatf("%0d LOADs and STOREs in flight, the unit has %0d contexts",
                     env.sb.mem_q.size(), MEM_IN_FLIGHT));
    end else if (env.sb.mem_q.size() == MEM_IN_FLIGHT) begin
      note("every context in use");
    end
  endfunction

  // TILES OF AN OP
  static function int written_tile(mxu_tb_op x);
    case (x.u.op)
      OP_LOAD: return x.is_mem() ? int'(x.u.tile) : -1;
      OP_MMA, OP_ZERO: return N_IN_TILES + int'(x.u.c_tile);
      default: return -1;
    endcase
  endfunction

  // A READC reads one row, so it meets only the rows from first_row on.
  static function bit reads_tile(mxu_tb_op x, int tile, int first_row);
    case (x.u.op)
      OP_MMA:
      return int'(x.u.a_tile) == tile || int'(x.u.b_tile) == tile ||
          N_IN_TILES + int'(x.u.c_tile) == tile;
      OP_READC: return N_IN_TILES + int'(x.u.c_tile) == tile && int'(x.u.row) >= first_row;
      OP_STORE: return x.is_mem() && int'(x.u.tile) == tile;
      default: return 1'b0;
    endcase
  endfunction

  // A younger op that issues after a faulted op and before its replay reports done must not
  // be one that the replay would change: a reader or writer of a faulted LOAD's tile, a
  // writer of a faulted STORE's source, or a memory op held by memory order. Rows below the
  // restart row are complete, so a READC of one of them is free.
  static function string replay_conflict(mxu_tb_op faulted, mxu_tb_op x);
    int tile = int'(faulted.u.tile);
    int first_row = faulted.fault ? int'(faulted.fault_row) : int'(faulted.u.row);
    if (faulted == x) return "";
    if (faulted.u.op == OP_LOAD) begin
      if (x.u.op == OP_STORE && x.is_mem()) return "a STORE issued behind a faulted LOAD";
      if (reads_tile(x, tile, first_row)) return "it reads the tile of a faulted LOAD";
      if (written_tile(x) == tile) return "it writes the tile of a faulted LOAD";
    end else begin
      if (x.is_mem()) return "a memory op issued behind a faulted STORE";
      if (written_tile(x) == tile) return "it writes the source of a faulted STORE";
    end
    return "";
  endfunction

  // REPLAY ORDER
  function mxu_tb_replay_watch watch_of(int number);
    foreach (watches[n]) if (watches[n].number == number) return watches[n];
    return null;
  endfunction

  // Replays that reported done, and faulted ops that the core took in this cycle
  function void replay_reports();
    for (int n = watches.size() - 1; n >= 0; n--) begin
      mxu_tb_replay_watch w = watches[n];
      if (!w.replaying || !w.op.done) continue;
      w.replaying = 1'b0;
      w.resent = 1'b0;
      if (w.op.fault) begin
        note("replay faults again");
        continue;
      end
      note("replay done");
      replayed.push_back(w.op);
      if (replayed.size() > 8) void'(replayed.pop_front());
      watches.delete(n);
    end

    foreach (env.core.faulted_q[n]) begin
      mxu_tb_op f = env.core.faulted_q[n];
      mxu_tb_replay_watch w = watch_of(f.number);
      if (w != null && w.op == f) continue;
      if (w == null) begin
        w = new(f);
        watches.push_back(w);
      end
      w.op = f;
      note("faulted op watched");

      // younger ops that issued while it was in flight
      foreach (history[h]) begin
        mxu_tb_op x = history[h];
        string why;
        if (x.issue_cycle <= f.issue_cycle || x.number <= f.number) continue;
        why = replay_conflict(f, x);
        if (why != "") begin
          fail($sformatf("%s issued in cycle %0d, before the done report of %s: %s", x.show(),
                         x.issue_cycle, f.show(), why));
        end else begin
          note("op issued before the done report of a faulted op");
        end
      end
    end
  endfunction

  // The flush after a trap, when the core re-sends the faulted ops. A faulted op that a test
  // took off the core's list is replayed as a new program op, so its watch ends.
  function void replays_sent();
    trap_flushes = env.core.trap_flushes;
    for (int n = watches.size() - 1; n >= 0; n--) begin
      bit found = 1'b0;
      foreach (env.core.replay_numbers[r]) begin
        if (env.core.replay_numbers[r] == watches[n].number) found = 1'b1;
      end
      if (found) begin
        watches[n].resent = 1'b1;
      end else begin
        note("replay left to the test");
        watches.delete(n);
      end
    end
  endfunction

  function void replay_checks(mxu_tb_op x);
    foreach (watches[n]) begin
      mxu_tb_replay_watch w = watches[n];
      string why;
      if (x.number == w.number && w.resent && !w.replaying && x.is_mem()) begin
        w.replaying = 1'b1;
        w.op = x;
        note("replay issued");
        continue;
      end
      if (x.number <= w.number) continue;
      why = replay_conflict(w.op, x);
      if (why != "") begin
        fail($sformatf("%s issued %s %s: %s", x.show(),
                       w.replaying ? "before the replay of" : "ahead of the replay of",
                       w.op.show(), why));
      end else if (w.replaying) begin
        note("op issued while a replay is in flight");
      end else begin
        note("op issued ahead of a replay");
      end
    end

    // dependent ops that waited for the replay
    foreach (replayed[n]) begin
      if (x.number > replayed[n].number && replay_conflict(replayed[n], x) != "") begin
        note("dependent op issued after its replay");
        break;
      end
    end
  endfunction

  // Only ops issued after the oldest memory op in flight can meet a later fault.
  function void trim_history();
    int oldest = env.cycle + 1;
    foreach (env.sb.mem_q[n]) begin
      if (env.sb.mem_q[n].issue_cycle < oldest) oldest = env.sb.mem_q[n].issue_cycle;
    end
    while (history.size() > 0 && history[0].issue_cycle < oldest) void'(history.pop_front());
  endfunction

  // ISSUE RULES
  function void issue_checks(mxu_tb_op x);
    int cycle = env.cycle;
    int written = written_tile(x);

    // CSR ops behind an MMA
    if (x.u.op inside {OP_CSRR, OP_CSRW}) begin
      if (cycle - last_mma < MMA_TO_C_READABLE) begin
        fail($sformatf("%s issued at t+%0d of the MMA before it, before its t+%0d", x.show(),
                       cycle - last_mma, MMA_TO_C_READABLE));
      end else if (cycle - last_mma < 2 * MMA_TO_C_READABLE) begin
        note("CSR op behind an MMA");
      end
    end

    // LOAD against the last read of an MMA
    if (x.u.op == OP_LOAD && int'(x.u.tile) < N_IN_TILES) begin
      int read = last_read[int'(x.u.tile)];
      if (cycle < read + STEPS - 1) begin
        fail($sformatf("%s issued at t+%0d of an MMA that reads its tile", x.show(),
                       cycle - read));
      end else if (cycle < read + 2 * STEPS) begin
        note("LOAD behind an MMA that reads its tile");
      end
    end

    // writer of the source of an older STORE
    if (written >= 0) begin
      foreach (stores[n]) begin
        mxu_tb_op s = stores[n];
        if (int'(s.u.tile) != written || s == x) continue;
        if (s.next_row < ROWS || s.open_rows > 0 || s.last_rsp_cycle >= cycle) begin
          fail($sformatf("%s writes tile %0d before the last response of %s", x.show(),
                         written, s.show()));
        end else begin
          note("writer behind a STORE of its tile");
        end
      end
    end

    replay_checks(x);
    history.push_back(x);

    if (x.u.op == OP_MMA) begin
      last_mma = cycle;
      last_read[int'(x.u.a_tile)] = cycle;
      last_read[int'(x.u.b_tile)] = cycle;
    end
    if (x.u.op == OP_STORE && x.is_mem()) stores.push_back(x);
    while (stores.size() > 0 && stores[0].done && stores[0].last_rsp_cycle < cycle - 1) begin
      void'(stores.pop_front());
    end
  endfunction
endclass
