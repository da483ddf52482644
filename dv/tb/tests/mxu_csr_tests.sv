// Top-level register tests: reset values, access, sticky flags and ordering.
package mxu_tb_csr_tests_pkg;
  import mxu_pkg::*;
  import mxu_ref_pkg::*;
  import mxu_tb_pkg::*;
  import mxu_tb_tests_pkg::*;
  import mxu_tb_fp_tests_pkg::*;

  localparam addr_t CSR_TILE_AREA = 64'h7000_0000;
  localparam addr_t CSR_RESULT_AREA = 64'h7100_0000;
  localparam csr_data_t ID_FULL_SIZE = 32'h0410_1010;
  localparam logic [7:0] E4M3_ONE = 8'h38;
  localparam logic [7:0] E5M2_INF = 8'h7C;
  localparam logic [31:0] FP32_2P24 = 32'h4B80_0000;  // 2^24, so 2^24 + 1 rounds
  localparam logic [31:0] FP32_SNAN = 32'h7F80_0001;
  localparam int N_CSR_ADDRS = 9;
  localparam csr_addr_t CSR_ADDRS[N_CSR_ADDRS] = '{
      CSR_ID,
      CSR_CFG,
      CSR_FFLAGS,
      CSR_RESTART,
      CSR_FAULT_INFO,
      CSR_STATUS,
      12'h006,
      12'h100,
      12'hFFF
  };

  // SHARED REGISTER TEST BASE
  virtual class mxu_csr_base_test extends mxu_fp_base_test;
    function new(mxu_tb_env env, string name);
      super.new(env, name);
    endfunction

    function int read_csr(csr_addr_t addr);
      return env.push(mk_csrr(addr));
    endfunction

    // Value of a CSRR by program number, checked against a spec value on the given bits
    function void expect_csr(int number, csr_data_t value, csr_data_t mask, string what);
      row_data_t data;
      if (!result_of(number, data)) begin
        fail($sformatf("%s: no CSRR result", what));
        return;
      end
      require(data[ROW_W-1:CSR_W] == '0, $sformatf("%s: CSRR not zero-extended", what));
      require(((data[CSR_W-1:0] ^ value) & mask) == '0, $sformatf(
              "%s: read 0x%08h, expected 0x%08h on bits 0x%08h", what, data[CSR_W-1:0], value, mask
              ));
    endfunction

    // STATUS as a CSRR must read it, from the accept and issue cycles at the ports:
    // busy set, freeze clear, and the ops accepted behind the CSRR before its issue
    // cycle. The value does not hold for a flush before the issue, nor across a reset.
    function csr_data_t status_value(int number);
      csr_data_t value = 32'h10;
      if (!env.issue_of.exists(number)) return value;
      foreach (env.accept_of[n]) begin
        if (n > number && env.accept_of[n] < env.issue_of[number]) value++;
      end
      return value;
    endfunction

    // Reset value of every register, read right behind one another
    function void read_all_csrs(ref int numbers[$]);
      numbers.delete();
      foreach (CSR_ADDRS[n]) numbers.push_back(read_csr(CSR_ADDRS[n]));
    endfunction

    function void expect_reset_values(int numbers[$], string what);
      foreach (CSR_ADDRS[n]) begin
        string label = $sformatf("%s, CSR 0x%03h", what, CSR_ADDRS[n]);
        case (CSR_ADDRS[n])
          CSR_ID: expect_csr(numbers[n], ID_FULL_SIZE, '1, label);
          CSR_STATUS: expect_csr(numbers[n], status_value(numbers[n]), '1, label);
          default: expect_csr(numbers[n], '0, '1, label);
        endcase
      end
    endfunction

    // CFG and FFLAGS set behind the trap of a LOAD that faults on restart_row, read back
    task set_before_reset(int restart_row, ref int numbers[$]);
      void'(env.push(mk_csrw(CSR_CFG, 32'h1)));
      void'(env.push(mk_csrw(CSR_FFLAGS, 32'h7)));
      settle();
      require(env.trap_cycles.size() == 1, "the planted fault did not trap");
      read_all_csrs(numbers);
      settle();
      expect_csr(numbers[1], 32'h1, '1, "CFG before reset");
      expect_csr(numbers[2], 32'h7, '1, "FFLAGS before reset");
      expect_csr(numbers[3], csr_data_t'(restart_row), '1, "RESTART before reset");
    endtask

    function void fill_c(int c, logic [31:0] word);
      row_data_t rows[ROWS];
      foreach (rows[r]) rows[r] = {WORDS{word}};
      load_rows(N_IN_TILES + c, CSR_TILE_AREA + addr_t'(64'(N_IN_TILES + c)) * 64'h1000, rows);
    endfunction

    // Every row holds value in byte 0 and zero elsewhere
    function void fill_lane0(int tile, logic [7:0] value);
      row_data_t rows[ROWS];
      foreach (rows[r]) rows[r] = row_data_t'(value);
      load_rows(tile, CSR_TILE_AREA + addr_t'(tile) * 64'h1000, rows);
    endfunction
  endclass

  // RESET VALUES
  class csr_reset_test extends mxu_csr_base_test;
    function new(mxu_tb_env env);
      super.new(env, "csr_reset");
    endfunction

    task body();
      int numbers[$];
      int first;
      int first_issue;
      watch_results();

      read_all_csrs(numbers);
      settle();
      expect_reset_values(numbers, "after power-on reset");

      // set every writable register and trap once, so reset has work to do
      fill_lane0(0, 8'h01);
      fill_lane0(1, 8'h01);
      env.lsu.add_fault(CSR_TILE_AREA + 64'h2000 + 64'd6 * ROW_BYTES, 4'd3);
      fill_lane0(2, 8'h01);
      set_before_reset(6, numbers);

      // reset under traffic, with register reads offered during reset
      for (int n = 0; n < 6; n++) void'(env.push(mk_mma(n % 4, 0, 1, FMT_E4M3)));
      void'(env.push(mk_load(3, CSR_TILE_AREA + 64'h2000)));
      env.wait_cycles(30);
      env.reset_left = 3;
      while (env.rst_n || env.reset_end_cycle >= 0) env.wait_cycles(1);
      read_all_csrs(numbers);
      first = numbers[0];
      env.wait_issue(first, first_issue);
      settle();
      require(env.accept_of.exists(first) && env.accept_of[first] == env.reset_end_cycle,
              "first CSRR after reset not taken in the first cycle after it");
      $display("first CSRR after reset accepted %0d cycles after reset ended",
               env.accept_of[first] - env.reset_end_cycle);
      expect_reset_values(numbers, "after reset under traffic");
    endtask
  endclass

  // ACCESS AND READ-ONLY FIELDS
  class csr_access_test extends mxu_csr_base_test;
    function new(mxu_tb_env env);
      super.new(env, "csr_access");
    endfunction

    task body();
      csr_data_t patterns[4] = '{32'hFFFF_FFFF, 32'h0000_0000, 32'hA5A5_A5A5, 32'h5A5A_5A5A};
      int reads[$];
      csr_data_t written[$];
      csr_addr_t addrs[$];
      watch_results();

      foreach (patterns[p]) begin
        foreach (CSR_ADDRS[n]) begin
          void'(env.push(mk_csrw(CSR_ADDRS[n], patterns[p])));
          reads.push_back(read_csr(CSR_ADDRS[n]));
          written.push_back(patterns[p]);
          addrs.push_back(CSR_ADDRS[n]);
        end
      end
      void'(env.push(mk_csrw(CSR_CFG, '0)));
      void'(env.push(mk_csrw(CSR_FFLAGS, '0)));
      settle();

      foreach (reads[n]) begin
        string label = $sformatf("CSR 0x%03h after writing 0x%08h", addrs[n], written[n]);
        case (addrs[n])
          CSR_ID: expect_csr(reads[n], ID_FULL_SIZE, '1, label);
          CSR_CFG: expect_csr(reads[n], written[n] & 32'h1, '1, label);
          CSR_FFLAGS: expect_csr(reads[n], written[n] & 32'h7, '1, label);
          CSR_STATUS: expect_csr(reads[n], status_value(reads[n]), '1, label);
          default: expect_csr(reads[n], '0, '1, label);
        endcase
      end
    endtask
  endclass

  // STICKY FLAGS
  class csr_fflags_test extends mxu_csr_base_test;
    int reads[$];
    csr_data_t expected[$];

    function new(mxu_tb_env env);
      super.new(env, "csr_fflags");
    endfunction

    // FFLAGS behind the ops pushed so far, and the value it must read
    function void read_fflags(csr_data_t value);
      reads.push_back(read_csr(CSR_FFLAGS));
      expected.push_back(value);
    endfunction

    task body();
      watch_results();

      fill_lane0(0, E4M3_ONE);
      fill_lane0(1, E4M3_ONE);
      fill_lane0(2, E5M2_INF);
      fill_lane0(3, 8'h00);
      fill_c(0, FP32_2P24);
      fill_c(1, '0);
      fill_c(2, FP32_SNAN);
      void'(env.push(mk_zero(3)));

      // each step: an op, then FFLAGS as it must read afterwards
      read_fflags(32'h0);
      void'(env.push(mk_mma(1, 0, 1, FMT_E4M3)));
      read_fflags(32'h0);
      void'(env.push(mk_mma(0, 0, 1, FMT_E4M3)));
      read_fflags(32'h1);
      void'(env.push(mk_mma(1, 0, 1, FMT_E4M3)));
      read_fflags(32'h1);
      void'(env.push(mk_mma(1, 0, 1, FMT_INT8)));
      read_fflags(32'h1);
      void'(env.push(mk_csrw(CSR_FFLAGS, '0)));
      read_fflags(32'h0);
      void'(env.push(mk_mma(2, 0, 1, FMT_E4M3)));
      read_fflags(32'h4);
      void'(env.push(mk_csrw(CSR_FFLAGS, 32'h2)));
      read_fflags(32'h2);
      fill_c(0, FP32_2P24);
      void'(env.push(mk_mma(0, 0, 1, FMT_E4M3)));
      read_fflags(32'h3);
      void'(env.push(mk_mma(3, 2, 3, FMT_E5M2)));
      read_fflags(32'h7);
      void'(env.push(mk_csrw(CSR_FFLAGS, 32'hFFFF_FFF8)));
      read_fflags(32'h0);
      settle();

      foreach (reads[n]) expect_csr(reads[n], expected[n], '1, $sformatf("FFLAGS step %0d", n));
    endtask
  endclass

  // ORDER AGAINST OLDER WORK
  class csr_order_test extends mxu_csr_base_test;
    function new(mxu_tb_env env);
      super.new(env, "csr_order");
    endfunction

    task body();
      int mma;
      int read;
      int clear;
      int status;
      int load;
      int store;
      int after_load;
      int after_store;
      int fault_store;
      id_t store_id;
      id_t load_id;
      watch_results();

      fill_lane0(0, E4M3_ONE);
      fill_lane0(1, E4M3_ONE);
      fill_c(0, FP32_2P24);
      fill_c(1, FP32_2P24);
      settle();

      // CSRR right behind an FP op sees its flag
      mma  = env.push(mk_mma(0, 0, 1, FMT_E4M3));
      read = read_csr(CSR_FFLAGS);
      settle();
      expect_csr(read, 32'h1, '1, "FFLAGS right behind an inexact MMA");

      // CSRW right behind an FP op clears its flag
      void'(env.push(mk_mma(1, 0, 1, FMT_E4M3)));
      clear = env.push(mk_csrw(CSR_FFLAGS, '0));
      read  = read_csr(CSR_FFLAGS);
      settle();
      expect_csr(read, 32'h0, '1, "FFLAGS after a CSRW behind an inexact MMA");

      // STATUS behind an MMA with five ops queued behind it
      mma    = env.push(mk_mma(2, 0, 1, FMT_INT8));
      status = read_csr(CSR_STATUS);
      for (int n = 0; n < 5; n++) void'(env.push(mk_zero(3)));
      settle();
      require(status_value(status) == 32'h15, $sformatf(
              "%0d ops accepted behind the STATUS read by its issue, expected 5",
              status_value(status) - 32'h10));
      expect_csr(status, 32'h15, '1, "STATUS behind an MMA with 5 ops queued");

      // CSR ops wait for older memory ops
      env.lsu.latency_once[CSR_TILE_AREA+64'h5000+64'd3*ROW_BYTES] = 90;
      fill_lane0(5, 8'h11);
      load = env.core.numbers - 1;
      after_load = read_csr(CSR_ID);
      env.lsu.latency_once[CSR_RESULT_AREA+64'd7*ROW_BYTES] = 90;
      store = env.push(mk_store(5, CSR_RESULT_AREA));
      after_store = read_csr(CSR_CFG);
      settle();
      if (id_of(
              load, load_id
          ) && id_of(
              store, store_id
          ) && dones_at.exists(
              load_id
          ) && dones_at.exists(
              store_id
          )) begin
        require(env.issue_of[after_load] >= dones_at[load_id],
                "CSRR issued before the older LOAD completed");
        require(env.issue_of[after_store] >= dones_at[store_id],
                "CSRR issued before the older STORE completed");
      end else begin
        fail("LOAD or STORE completion not seen");
      end

      // RESTART and FAULT_INFO of a faulted STORE, read-only afterwards
      env.lsu.add_fault(CSR_RESULT_AREA + 64'h1000 + 64'd9 * ROW_BYTES, 4'hB);
      fault_store = env.push(mk_store(8 + 1, CSR_RESULT_AREA + 64'h1000));
      settle();
      require(env.trap_cycles.size() == 1, "the faulted STORE did not trap");
      void'(env.push(mk_csrw(CSR_RESTART, '0)));
      void'(env.push(mk_csrw(CSR_FAULT_INFO, '0)));
      read   = read_csr(CSR_RESTART);
      status = read_csr(CSR_FAULT_INFO);
      settle();
      if (id_of(fault_store, store_id)) begin
        expect_csr(read, 32'h9, '1, "RESTART after a STORE fault on row 9");
        expect_csr(status, {12'h0, 4'hB, 2'b00, 1'b1, 1'b1, 4'd9, store_id}, '1,
                   "FAULT_INFO after a STORE fault on row 9");
      end else begin
        fail("faulted STORE id not seen");
      end
    endtask
  endclass

  // STATUS COUNT
  class csr_status_test extends mxu_csr_base_test;
    int before_issue;  // sweep runs by the accept of the younger op against the CSRR's issue
    int at_issue;
    int after_issue;
    int flush_at_issue;

    function new(mxu_tb_env env);
      super.new(env, "csr_status");
    endfunction

    // The stimulus must reach the count that the case is about before the read is compared.
    function void expect_status(int number, int count, string what);
      csr_data_t value = status_value(number);
      require(value == 32'h10 + csr_data_t'(count), $sformatf(
              "%s: %0d ops accepted behind the CSRR by its issue, the case needs %0d",
              what,
              value - 32'h10,
              count
              ));
      expect_csr(number, 32'h10 + csr_data_t'(count), '1, what);
    endfunction

    // One younger op is held back and offered delay cycles after the MMA issues, so that
    // the sweep moves its accept across the issue cycle of the STATUS read.
    task offer_around_issue(int delay);
      int mma;
      int status;
      int younger;
      int mma_issue;
      int accept;
      int issue;

      mma    = env.push(mk_mma(0, 0, 1, FMT_INT8));
      status = read_csr(CSR_STATUS);
      while (!env.accept_of.exists(status)) env.wait_cycles(1);
      env.core.hold = 1'b1;
      younger = env.push(mk_zero(3));
      env.wait_issue(mma, mma_issue);
      while (env.cycle < mma_issue + delay) env.wait_cycles(1);
      env.core.hold = 1'b0;
      settle();

      if (!env.issue_of.exists(status) || !env.accept_of.exists(younger)) begin
        fail($sformatf("delay %0d: the STATUS read did not issue or the ZERO was not taken", delay));
        return;
      end
      accept = env.accept_of[younger];
      issue  = env.issue_of[status];
      if (accept < issue) before_issue++;
      else if (accept == issue) at_issue++;
      else after_issue++;
      $display("delay %0d: MMA issued in %0d, STATUS read in %0d, ZERO taken in %0d", delay,
               mma_issue, issue, accept);
      expect_status(status, accept < issue ? 1 : 0, $sformatf(
                    "STATUS with a ZERO taken %0d cycles after its issue", accept - issue));
    endtask

    // A flush placed delay cycles after the MMA issues, near the issue of a read with two
    // ZEROs behind it. The count is taken at the start of the issue cycle, so a flush in
    // that cycle or later leaves both ZEROs in it.
    task flush_around_issue(int delay);
      int mma;
      int status;
      int mma_issue;
      int flush_cycle;
      int issue;
      int last;
      int first_accept;  // of the second ZERO, before any flush
      bit flushed = 1'b0;

      mma    = env.push(mk_mma(0, 0, 1, FMT_INT8));
      status = read_csr(CSR_STATUS);
      void'(env.push(mk_zero(3)));
      last = env.push(mk_zero(2));
      while (!env.accept_of.exists(last)) env.wait_cycles(1);
      first_accept = env.accept_of[last];
      env.wait_issue(mma, mma_issue);
      flush_cycle = mma_issue + delay;
      env.core.flush_at = flush_cycle;
      settle();

      foreach (env.flush_cycles[n]) flushed = flushed || env.flush_cycles[n] == flush_cycle;
      if (!env.issue_of.exists(status) || !flushed) begin
        fail($sformatf("flush delay %0d: the STATUS read did not issue or the flush was lost",
                       delay));
        return;
      end
      issue = env.issue_of[status];
      $display("flush delay %0d: MMA issued in %0d, flush in %0d, STATUS read in %0d", delay,
               mma_issue, flush_cycle, issue);
      if (flush_cycle >= issue) begin
        if (flush_cycle == issue) flush_at_issue++;
        require(first_accept < issue, "the ZEROs were not both taken before the STATUS read issued");
        expect_csr(status, 32'h12, '1, $sformatf(
                   "STATUS with a flush %0d cycles after its issue", flush_cycle - issue));
      end else begin
        expect_csr(status, status_value(status), '1, $sformatf(
                   "STATUS with a flush %0d cycles before its issue", issue - flush_cycle));
      end
    endtask

    task body();
      int status;
      int reads[$];
      watch_results();

      fill_lane0(0, 8'h01);
      fill_lane0(1, 8'h01);
      for (int c = 0; c < N_C_TILES; c++) void'(env.push(mk_zero(c)));
      settle();

      // nothing behind the read
      status = read_csr(CSR_STATUS);
      settle();
      expect_status(status, 0, "STATUS alone");
      void'(env.push(mk_mma(0, 0, 1, FMT_INT8)));
      status = read_csr(CSR_STATUS);
      settle();
      expect_status(status, 0, "STATUS behind an MMA");

      // one op behind it
      void'(env.push(mk_mma(0, 0, 1, FMT_INT8)));
      status = read_csr(CSR_STATUS);
      void'(env.push(mk_zero(3)));
      settle();
      expect_status(status, 1, "STATUS with one ZERO behind it");

      // seven ops fill the queue behind it
      void'(env.push(mk_mma(1, 0, 1, FMT_INT8)));
      status = read_csr(CSR_STATUS);
      for (int n = 0; n < 7; n++) void'(env.push((n % 2 == 1) ? mk_readc(1, n) : mk_zero(3)));
      settle();
      expect_status(status, 7, "STATUS with a full queue behind it");

      // the same with two more ops waiting outside the queue, so one may be taken as the
      // read leaves it
      void'(env.push(mk_mma(1, 0, 1, FMT_INT8)));
      status = read_csr(CSR_STATUS);
      for (int n = 0; n < 9; n++) void'(env.push((n % 2 == 1) ? mk_readc(1, n) : mk_zero(3)));
      settle();
      $display("STATUS with a full queue and two ops waiting: %0d ops taken behind it by its issue",
               status_value(status) - 32'h10);
      expect_csr(status, status_value(status), '1, "STATUS with a full queue and two ops waiting");

      // four reads in a row behind an MMA
      void'(env.push(mk_mma(2, 0, 1, FMT_INT8)));
      for (int n = 0; n < 4; n++) reads.push_back(read_csr(CSR_STATUS));
      settle();
      foreach (reads[n]) expect_status(reads[n], 3 - n, $sformatf("STATUS read %0d of 4 in a row", n));

      // one op taken before, in and after the issue cycle
      for (int delay = 14; delay <= 28; delay++) offer_around_issue(delay);
      $display("younger op taken before the issue in %0d runs, in the issue cycle in %0d, after in %0d",
               before_issue, at_issue, after_issue);
      require(before_issue > 0, "the sweep never took the ZERO before the issue cycle");
      require(at_issue > 0, "the sweep never took the ZERO in the issue cycle");
      require(after_issue > 0, "the sweep never took the ZERO after the issue cycle");

      // a flush before, in and after the issue cycle
      for (int delay = 20; delay <= 24; delay++) flush_around_issue(delay);
      require(flush_at_issue > 0, "no flush fell in the issue cycle of a STATUS read");
    endtask
  endclass

endpackage
