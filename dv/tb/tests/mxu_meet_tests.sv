// Top-level tests where two requests meet on one tile, one port or one cycle.
package mxu_tb_meet_tests_pkg;
  import mxu_pkg::*;
  import mxu_ref_pkg::*;
  import mxu_tb_pkg::*;
  import mxu_tb_tests_pkg::*;
  import mxu_tb_fp_tests_pkg::*;

  localparam addr_t MEET_AREA = 64'h8000_0000;  // tile images, 4 KiB apart
  localparam addr_t MEET_RESULT_AREA = 64'h8100_0000;
  localparam int FAST = 4;  // shortest LSU latency
  localparam int SLOW = 60;  // latency that keeps a row outstanding
  localparam int HELD = 100000;  // a response the test places by hand

  // SHARED
  virtual class meet_test extends mxu_fp_base_test;
    int issue_count[int];  // by program number, replays included
    int first_issue[int];
    int first_done[int];  // first done report by program number
    int done_count[int];  // done reports by program number, replays included
    int number_of[id_t];  // program number of the op last issued with the id
    int images;  // images handed out so far

    function new(mxu_tb_env env, string name);
      super.new(env, name);
    endfunction

    task monitor();
      forever begin
        @(env.tick);
        if (env.s_issued_op != null) begin
          int number = env.s_issued_op.number;
          if (!issue_count.exists(number)) begin
            issue_count[number] = 0;
            first_issue[number] = env.cycle;
          end
          issue_count[number]++;
          number_of[env.s_issued_id] = number;
        end
        if (env.s_done_valid && number_of.exists(env.s_done.id)) begin
          int number = number_of[env.s_done.id];
          if (!first_done.exists(number)) first_done[number] = env.cycle;
          done_count[number]++;
        end
      end
    endtask

    task start();
      watch_results();
      fork
        monitor();
      join_none
    endtask

    function addr_t next_image();
      images++;
      return MEET_AREA + addr_t'(images) * 64'h1000;
    endfunction

    // A fresh image in memory, returned for the test's own checks
    function void write_image(addr_t base, output row_data_t rows[ROWS]);
      foreach (rows[r]) begin
        rows[r] = rand_row();
        env.mem_write(base + addr_t'(r * ROW_BYTES), rows[r]);
      end
    endfunction

    function void row_latency(addr_t base, int first_row, int latency);
      for (int r = first_row; r < ROWS; r++) env.lsu.latency_once[base+addr_t'(r*ROW_BYTES)] = latency;
    endfunction

    function void slow_rows(addr_t base);
      for (int r = 0; r < ROWS; r++) begin
        env.lsu.latency_once[base+addr_t'(r*ROW_BYTES)] = SLOW - 2 * r;
      end
    endfunction

    // The issued memory op has sent every row and waits for this many responses
    function bit waits_for(int number, int open_rows);
      foreach (env.sb.mem_q[n]) begin
        if (env.sb.mem_q[n].number == number)
          return env.sb.mem_q[n].next_row == ROWS && env.sb.mem_q[n].open_rows == open_rows;
      end
      return 1'b0;
    endfunction

    function int issues(int number);
      return issue_count.exists(number) ? issue_count[number] : 0;
    endfunction

    function int issued_at(int number);
      return first_issue.exists(number) ? first_issue[number] : -1;
    endfunction

    function int done_at(int number);
      return first_done.exists(number) ? first_done[number] : -1;
    endfunction

    function int dones(int number);
      return done_count.exists(number) ? done_count[number] : 0;
    endfunction

    function void require_memory(addr_t base, row_data_t rows[ROWS], string what);
      for (int r = 0; r < ROWS; r++) begin
        row_data_t seen = env.lsu.read_row(base + addr_t'(r * ROW_BYTES));
        require(seen == rows[r], $sformatf(
                "%s: memory row %0d differs from the program-order value", what, r));
      end
    endfunction
  endclass

  // WRITERS BEHIND A FAULTED STORE
  // A younger op that writes the source of a STORE must leave it alone until the
  // STORE has completed, or the replay from the restart row stores the new value.
  class meet_store_source_test extends meet_test;
    function new(mxu_tb_env env);
      super.new(env, "meet_store_source");
    endfunction

    task round(int index, int tile, int writer_kind);
      row_data_t image[ROWS];
      row_data_t other[ROWS];
      addr_t source = next_image();
      addr_t spare = next_image();
      addr_t area = MEET_RESULT_AREA + addr_t'(index) * 64'h1000;
      addr_t faulting = area + 9 * ROW_BYTES;
      int store;
      int writer;
      int traps = env.trap_cycles.size();
      string what;

      write_image(source, image);
      write_image(spare, other);
      for (int r = 0; r < ROWS; r++) env.mem_write(area + addr_t'(r * ROW_BYTES), rand_row());
      void'(env.push(mk_load(tile, source)));
      settle();

      // Row 9 faults and answers last, so the freeze starts with the STORE's last response.
      env.lsu.add_fault(faulting, 4'd13);
      env.lsu.latency_once[faulting] = SLOW;
      store = env.push(mk_store(tile, area));
      case (writer_kind)
        0: begin
          writer = env.push(mk_mma(tile - N_IN_TILES, 0, 1, FMT_INT8, 1, 0));
          what   = "MMA on the stored C";
        end
        1: begin
          writer = env.push(mk_zero(tile - N_IN_TILES));
          what   = "ZERO of the stored C";
        end
        default: begin
          writer = env.push(mk_load(tile, spare));
          what   = "LOAD into the stored tile";
        end
      endcase
      if (tile >= N_IN_TILES) begin
        void'(env.push(mk_readc(tile - N_IN_TILES, 9)));
        void'(env.push(mk_readc(tile - N_IN_TILES, 15)));
      end else begin
        void'(env.push(mk_mma(3, tile, 2, FMT_INT8)));
        void'(env.push(mk_readc(3, 9)));
      end
      settle();

      require(env.trap_cycles.size() == traps + 1, $sformatf("%s: no trap", what));
      require(issues(store) == 2, $sformatf("%s: STORE issued %0d times, expected 2", what,
                                            issues(store)));
      require(issues(writer) == 1, $sformatf("%s: issued %0d times", what, issues(writer)));
      require(issued_at(writer) > done_at(store), $sformatf(
              "%s issued in cycle %0d, the faulted STORE reported done in %0d",
              what,
              issued_at(
                  writer
              ),
              done_at(
                  store
              )
              ));
      require_memory(area, image, what);
      require_known(tile, what);
      $display("%s: STORE issued %0d, done %0d, trap %0d, writer issued %0d", what,
               issued_at(store), done_at(store), env.trap_cycles[$], issued_at(writer));
    endtask

    task body();
      start();
      preload_all();
      zero_all_c();
      settle();
      round(0, N_IN_TILES + 0, 0);
      round(1, N_IN_TILES + 1, 1);
      round(2, N_IN_TILES + 2, 2);
      round(3, 5, 2);
    endtask
  endclass

  // ORDER ON ONE ACCUMULATOR TILE
  class meet_c_order_test extends meet_test;
    function new(mxu_tb_env env);
      super.new(env, "meet_c_order");
    endfunction

    task read_back(int c, string what);
      int reads[$];
      read_all(c, reads);
      settle();
      require_known(N_IN_TILES + c, what);
    endtask

    task body();
      row_data_t rows[ROWS];
      addr_t base;
      start();
      preload_all();
      zero_all_c();
      settle();

      // MMA, then a LOAD into its C whose rows answer at once
      base = next_image();
      write_image(base, rows);
      row_latency(base, 0, FAST);
      void'(env.push(mk_mma(0, 0, 1, FMT_INT8)));
      void'(env.push(mk_load(N_IN_TILES + 0, base)));
      read_back(0, "LOAD behind an MMA on its C");

      // the same from row 8, so rows 0 to 7 keep the MMA's result
      base = next_image();
      write_image(base, rows);
      row_latency(base, 8, FAST);
      void'(env.push(mk_mma(0, 2, 3, FMT_INT4, 0, 1)));
      void'(env.push(mk_load(N_IN_TILES + 0, base, 64, 8)));
      read_back(0, "LOAD from row 8 behind an MMA on its C");

      // a chain of two, then the LOAD
      base = next_image();
      write_image(base, rows);
      row_latency(base, 0, FAST);
      void'(env.push(mk_mma(1, 4, 5, FMT_INT8)));
      void'(env.push(mk_mma(1, 6, 7, FMT_INT8, 0, 0)));
      void'(env.push(mk_load(N_IN_TILES + 1, base)));
      read_back(1, "LOAD behind a chain on its C");

      // MMA, then ZERO of its C
      void'(env.push(mk_mma(2, 1, 2, FMT_INT8)));
      void'(env.push(mk_zero(2)));
      read_back(2, "ZERO behind an MMA on its C");

      // slow LOAD into a C, then ZERO, MMA or READC of it
      base = next_image();
      write_image(base, rows);
      slow_rows(base);
      void'(env.push(mk_load(N_IN_TILES + 2, base)));
      void'(env.push(mk_zero(2)));
      read_back(2, "ZERO behind a LOAD into its C");

      base = next_image();
      write_image(base, rows);
      slow_rows(base);
      void'(env.push(mk_load(N_IN_TILES + 3, base)));
      void'(env.push(mk_mma(3, 3, 4, FMT_INT8)));
      read_back(3, "MMA behind a LOAD into its C");

      base = next_image();
      write_image(base, rows);
      slow_rows(base);
      void'(env.push(mk_load(N_IN_TILES + 3, base)));
      read_back(3, "READC behind a LOAD into its C");

      // LOAD into another C whose rows land during the write-back of an MMA
      for (int lag = 0; lag < 4; lag++) begin
        base = next_image();
        write_image(base, rows);
        row_latency(base, 0, FAST + lag);
        void'(env.push(mk_mma(0, 5, 6, FMT_INT8)));
        void'(env.push(mk_load(N_IN_TILES + 1, base)));
        read_back(0, "MMA beside a LOAD into another C");
        require_known(N_IN_TILES + 1, "LOAD beside an MMA on another C");
      end
      read_back(1, "LOAD beside an MMA on another C");
    endtask
  endclass

  // TWO LOADS INTO ONE TILE
  class meet_two_loads_test extends meet_test;
    function new(mxu_tb_env env);
      super.new(env, "meet_two_loads");
    endfunction

    task round(int tile, addr_t stride, int row, string what);
      row_data_t older_rows[ROWS];
      row_data_t younger_rows[ROWS];
      row_data_t expected[ROWS];
      addr_t older_base = next_image();
      addr_t younger_base = next_image();
      addr_t area = MEET_RESULT_AREA + 64'h10_0000 + addr_t'(images) * 64'h1000;
      int older;
      int younger;

      write_image(older_base, older_rows);
      write_image(younger_base, younger_rows);
      slow_rows(older_base);
      for (int r = 0; r < ROWS; r++) begin
        env.lsu.latency_once[younger_base+addr_t'(r)*stride] = FAST;
        expected[r] = (r < row) ? older_rows[r] : younger_rows[(stride == 0) ? 0 : r];
      end

      older   = env.push(mk_load(tile, older_base));
      younger = env.push(mk_load(tile, younger_base, stride, row));
      if (tile < N_IN_TILES) void'(env.push(mk_mma(0, tile, tile, FMT_INT8)));
      else void'(env.push(mk_readc(tile - N_IN_TILES, ROWS - 1)));
      void'(env.push(mk_store(tile, area)));
      settle();

      require(issued_at(younger) >= done_at(older), $sformatf(
              "%s: younger LOAD issued in %0d, the older reported done in %0d",
              what,
              issued_at(
                  younger
              ),
              done_at(
                  older
              )
              ));
      require_memory(area, expected, what);
      $display("%s: older issued %0d done %0d, younger issued %0d done %0d", what,
               issued_at(older), done_at(older), issued_at(younger), done_at(younger));
    endtask

    task body();
      start();
      preload_all();
      zero_all_c();
      settle();
      round(3, 64, 0, "input tile");
      round(N_IN_TILES + 1, 64, 0, "C tile");
      round(4, 64, 8, "younger from row 8");
      round(6, 0, 0, "younger with stride 0");
      round(N_IN_TILES + 2, 64, ROWS - 1, "C tile, younger from row 15");
    endtask
  endclass

  // FULL QUEUE
  class meet_queue_full_test extends meet_test;
    function new(mxu_tb_env env);
      super.new(env, "meet_queue_full");
    endfunction

    task body();
      row_data_t rows[ROWS];
      addr_t base = next_image();
      int load;
      int mma;
      int zeros[$];
      int accepted;
      int most = 0;
      int refused = 0;
      start();
      preload_all();
      zero_all_c();
      settle();

      // The MMA waits for every row of the LOAD, and the ops behind it fill the queue.
      write_image(base, rows);
      for (int r = 0; r < ROWS; r++) env.lsu.latency_once[base+addr_t'(r*ROW_BYTES)] = 200;
      load = env.push(mk_load(0, base));
      mma  = env.push(mk_mma(0, 0, 1, FMT_INT8));
      for (int n = 0; n < QUEUE_MICRO_OPS + 4; n++) zeros.push_back(env.push(mk_zero(1 + n % 3)));
      void'(env.push(mk_readc(0, 0)));

      // count the ops held while the MMA waits
      while (!env.issue_of.exists(mma)) begin
        env.wait_cycles(1);
        if (!env.issue_of.exists(load)) continue;
        accepted = env.core.pending_q.size();
        if (accepted > most) most = accepted;
        if (env.core.valid && !env.s_ready && env.rst_n) refused++;
        if (!env.s_ready && accepted < QUEUE_MICRO_OPS && env.cycle > env.issue_of[load] + 2) begin
          fail($sformatf("o_uop_ready low with %0d ops queued and none issuing", accepted));
        end
      end
      settle();

      require(most == QUEUE_MICRO_OPS, $sformatf(
              "%0d ops held while the head waited, the queue holds %0d", most, QUEUE_MICRO_OPS));
      require(refused > 0, "no op was offered to the full queue");
      require(issues(mma) == 1, "the MMA did not issue once");
      $display("held %0d ops, refused %0d offers", most, refused);
    endtask
  endclass

  // FLUSH IN THE ISSUE CYCLE OF EACH KIND
  // Each op waits behind an MMA on C0, so its issue cycle is known from a run
  // without a flush. A flush in that cycle leaves the op issued and running, and
  // a flush one cycle earlier cancels its selection.
  class meet_flush_issue_test extends meet_test;
    function new(mxu_tb_env env);
      super.new(env, "meet_flush_issue");
    endfunction

    function uop_t make(int kind, addr_t base);
      case (kind)
        0: return mk_readc(0, 5);
        1: return mk_csrr(CSR_FFLAGS);
        2: return mk_zero(0);
        3: return mk_csrw(CSR_FFLAGS, 32'h5);
        4: return mk_load(N_IN_TILES + 0, base);
        default: return mk_store(N_IN_TILES + 0, base);
      endcase
    endfunction

    // Returns the issue of the op behind the MMA, counted from the MMA's issue
    task point(int kind, int flush_offset, output int offset);
      row_data_t rows[ROWS];
      addr_t base = next_image();
      int mma;
      int op;
      int mma_cycle;
      int flush_cycle = -1;
      uop_t u;
      write_image(base, rows);
      u    = make(kind, base);
      mma  = env.push(mk_mma(0, 1, 2, FMT_E4M3));
      op   = env.push(u);
      void'(env.push(mk_readc(0, 9)));
      void'(env.push(mk_csrr(CSR_FFLAGS)));
      env.wait_issue(mma, mma_cycle);
      if (flush_offset >= 0) begin
        flush_cycle = mma_cycle + flush_offset;
        env.core.flush_at = flush_cycle;
      end
      settle();
      offset = issued_at(op) - mma_cycle;
      require(issues(op) == 1, $sformatf(
              "%s with a flush at t+%0d: issued %0d times", u.op.name(), flush_offset, issues(op)));
      if (flush_offset >= 0) begin
        require(env.flush_cycles.size() > 0 && env.flush_cycles[$] == flush_cycle, $sformatf(
                "%s: no flush in cycle %0d", u.op.name(), flush_cycle));
      end
      if (flush_offset < 0) $display("%s without a flush: issued at t+%0d", u.op.name(), offset);
      else $display("%s with a flush at t+%0d: issued at t+%0d", u.op.name(), flush_offset, offset);
    endtask

    task body();
      start();
      preload_all();
      for (int c = 0; c < N_C_TILES; c++) begin
        row_data_t rows[ROWS];
        foreach (rows[r]) rows[r] = fp32_row();
        env.load_tile(N_IN_TILES + c, MEET_AREA + 64'h80_0000 + addr_t'(c) * 64'h1000, rows);
      end
      for (int t = 0; t < N_IN_TILES; t++) begin
        row_data_t rows[ROWS];
        foreach (rows[r]) rows[r] = fp_row(0);
        env.load_tile(t, MEET_AREA + 64'h90_0000 + addr_t'(t) * 64'h1000, rows);
      end
      settle();
      for (int kind = 0; kind < 6; kind++) begin
        int free_offset;
        int offset;
        point(kind, -1, free_offset);
        point(kind, free_offset, offset);
        require(offset == free_offset, $sformatf(
                "kind %0d: flush in its issue cycle moved the issue from t+%0d to t+%0d", kind,
                free_offset, offset));
        point(kind, free_offset - 1, offset);
        require(offset > free_offset, $sformatf(
                "kind %0d: issued at t+%0d after a flush in its selection cycle t+%0d", kind,
                offset, free_offset - 1));
        point(kind, free_offset + 1, offset);
        require(offset == free_offset, $sformatf(
                "kind %0d: flush one cycle after its issue moved it to t+%0d", kind, offset));
      end
    endtask
  endclass

  // FAULT FREEZE AT THE ISSUE OF A CHAINED MMA
  // A LOAD of an unrelated tile faults on its last response, placed by hand in the
  // cycles around the issue of the second MMA of a chain.
  class meet_freeze_chain_test extends meet_test;
    fmt_e fmt;

    function new(mxu_tb_env env, string name, fmt_e fmt);
      super.new(env, name);
      this.fmt = fmt;
    endfunction

    task point(int offset);
      row_data_t rows[ROWS];
      addr_t base = next_image();
      addr_t faulting = base + addr_t'((ROWS - 1) * ROW_BYTES);
      int load;
      int first;
      int second;
      int first_cycle;
      int response;
      int traps = env.trap_cycles.size();
      int reads[$];
      bit placed = 1'b0;

      write_image(base, rows);
      row_latency(base, 0, FAST);
      env.lsu.latency_once[faulting] = HELD;
      env.lsu.add_fault(faulting, 4'd7);
      load = env.push(mk_load(7, base));
      while (!waits_for(load, 1)) env.wait_cycles(1);

      first  = env.push(mk_mma(0, 0, 1, fmt, 1, 1));
      second = env.push(mk_mma(0, 2, 3, fmt, 1, 0));
      read_all(0, reads);
      env.wait_issue(first, first_cycle);
      response = first_cycle + STEPS + offset;
      foreach (env.lsu.open_q[n]) begin
        if (env.lsu.open_q[n].addr == faulting) begin
          env.lsu.open_q[n].due = response;
          placed = 1'b1;
        end
      end
      require(placed && env.cycle < response - 1, $sformatf(
              "offset %0d: the fault response could not be placed", offset));
      settle();

      require(env.trap_cycles.size() == traps + 1, $sformatf("offset %0d: no trap", offset));
      require(env.sb.freeze_cycle < 0, $sformatf("offset %0d: freeze still held", offset));
      require(issues(first) == 1 && issues(second) == 1 && issues(load) == 2, $sformatf(
              "offset %0d: issued %0d, %0d and %0d times (MMA, MMA, LOAD)",
              offset,
              issues(
                  first
              ),
              issues(
                  second
              ),
              issues(
                  load
              )
              ));
      require(issued_at(second) <= response + 2 || issued_at(second) > env.trap_cycles[$],
              $sformatf(
              "offset %0d: the second MMA issued at fault+%0d, before the trap",
              offset,
              issued_at(
                  second
              ) - response
              ));
      require_known(N_IN_TILES + 0, $sformatf("offset %0d", offset));
      $display("fault at t+%0d: second MMA at t+%0d, trap at t+%0d", STEPS + offset,
               issued_at(second) - first_cycle, env.trap_cycles[$] - first_cycle);
    endtask

    task body();
      start();
      for (int t = 0; t < 4; t++) begin
        row_data_t rows[ROWS];
        foreach (rows[r]) rows[r] = (fmt == FMT_INT8) ? rand_row() : fp_row(0);
        env.load_tile(t, MEET_AREA + 64'h90_0000 + addr_t'(t) * 64'h1000, rows);
      end
      for (int offset = -5; offset <= 2; offset++) begin
        row_data_t rows[ROWS];
        foreach (rows[r]) rows[r] = (fmt == FMT_INT8) ? rand_row() : fp32_row();
        env.load_tile(N_IN_TILES, MEET_AREA + 64'hA0_0000, rows);
        settle();
        point(offset);
      end
    endtask
  endclass

  // REGISTER READS RIGHT BEHIND A FAULTED LOAD
  // The CSRRs wait for the LOAD, whose last response faults, so they meet the
  // freeze and the trap. Each reads the registers of this fault.
  class meet_csr_fault_test extends meet_test;
    function new(mxu_tb_env env);
      super.new(env, "meet_csr_fault");
    endfunction

    task body();
      csr_addr_t order[4] = '{CSR_STATUS, CSR_RESTART, CSR_FAULT_INFO, CSR_FFLAGS};
      start();
      preload_all();
      settle();
      for (int round = 0; round < 4; round++) begin
        row_data_t rows[ROWS];
        addr_t base = next_image();
        int fault_row = ROWS - 1 - 3 * round;
        addr_t faulting = base + addr_t'(fault_row * ROW_BYTES);
        cause_t cause = cause_t'(round + 2);
        int load;
        int reads[4];
        csr_addr_t addrs[4];
        int response = -1;
        int traps = env.trap_cycles.size();
        id_t load_id;

        write_image(base, rows);
        row_latency(base, 0, FAST);
        env.lsu.latency_once[faulting] = 40;
        env.lsu.add_fault(faulting, cause);
        load = env.push(mk_load(round, base));
        foreach (reads[n]) begin
          addrs[n] = order[(n + round) % 4];
          reads[n] = env.push(mk_csrr(addrs[n]));
        end
        while (response < 0) begin
          env.wait_cycles(1);
          foreach (env.lsu.open_q[n]) begin
            if (env.lsu.open_q[n].addr == faulting) response = env.lsu.open_q[n].due;
          end
        end
        settle();

        require(env.trap_cycles.size() == traps + 1, $sformatf("round %0d: no trap", round));
        require(id_of(load, load_id), $sformatf("round %0d: LOAD id not seen", round));
        foreach (reads[n]) begin
          row_data_t data;
          csr_data_t value;
          if (!result_of(reads[n], data)) begin
            fail($sformatf("round %0d: no result for the CSRR of 0x%03h", round, addrs[n]));
            continue;
          end
          value = data[CSR_W-1:0];
          case (addrs[n])
            CSR_STATUS:
            require(value[5] == 1'b0, $sformatf("round %0d: STATUS reads the freeze", round));
            CSR_RESTART:
            require(value == csr_data_t'(fault_row), $sformatf(
                    "round %0d: RESTART reads %0d, the LOAD faulted on row %0d", round, value,
                    fault_row));
            CSR_FAULT_INFO:
            require(value == {12'h0, cause, 2'b00, 1'b1, 1'b0, 4'(round), load_id}, $sformatf(
                    "round %0d: FAULT_INFO reads 0x%08h", round, value));
            default: ;
          endcase
        end
        $display("round %0d: fault response %0d, LOAD done %0d, trap %0d, first CSRR %0d",
                 round, response, done_at(load), env.trap_cycles[$], issued_at(reads[0]));
      end
    endtask
  endclass

endpackage
