// Top-level tests of the scan enable.
package mxu_tb_scan_tests_pkg;
  import mxu_pkg::*;
  import mxu_tb_pkg::*;
  import mxu_tb_tests_pkg::*;

  localparam addr_t SCAN_AREA = 64'hB000_0000;  // reloaded tile images, 4 KiB apart
  localparam int SCAN_CYCLES = 32;  // clock edges with the enable high, per window
  localparam int SCAN_TAIL = 8;  // cycles watched after the enable falls
  localparam int PAIRS = ROWS / 2;

  // SCAN PROBE
  // Reads the register flags of the gate probe interface once a cycle. After every clock edge
  // with i_scan_en high, every register must hold the D input of that edge, and its gated
  // clock must have risen exactly once.
  class scan_probe;
    localparam int KINDS = 5;
    localparam int A_OPERAND = 0;
    localparam int B_OPERAND = 1;
    localparam int DRAIN = 2;
    localparam int SUM = 3;
    localparam int CARRY = 4;
    localparam int REGISTERS = ROWS + COLS + PAIRS * COLS + 2 * ROWS * COLS;
    localparam string KIND_NAMES[KINDS] = '{
        "A operand",
        "B operand",
        "odd-row drain copy",
        "accumulator sum",
        "accumulator carry"
    };
    localparam int MESSAGES = 4;  // failures printed per window

    mxu_tb_env env;
    virtual mxu_tb_gate_if vif;
    string names[$];
    int kinds[$];

    // flags of the last sample, by register
    bit loaded[$];
    bit changed[$];
    int edges[$];

    bit started;
    bit scan_last;  // enable before the last clock edge

    // WINDOW COUNTS
    int scan_edges;
    int clock_failures;
    int load_failures;
    int changed_edges[KINDS];  // register edges with D other than the register
    bit changed_in_window[REGISTERS];

    // TEST COUNTS
    int windows;
    int scan_edges_total;
    int checks_total;
    int changed_total[REGISTERS];

    function new(mxu_tb_env env);
      this.env = env;
      vif = env.gate_vif;
      for (int r = 0; r < ROWS; r++) begin
        add_register(A_OPERAND, $sformatf("A operand register of row %0d", r));
      end
      for (int c = 0; c < COLS; c++) begin
        add_register(B_OPERAND, $sformatf("B operand register of column %0d", c));
      end
      for (int p = 0; p < PAIRS; p++) begin
        for (int c = 0; c < COLS; c++) begin
          add_register(DRAIN, $sformatf("odd-row drain copy of pair %0d, column %0d", p, c));
        end
      end
      for (int r = 0; r < ROWS; r++) begin
        for (int c = 0; c < COLS; c++) begin
          add_register(SUM, $sformatf("sum register of cell (%0d, %0d)", r, c));
        end
      end
      for (int r = 0; r < ROWS; r++) begin
        for (int c = 0; c < COLS; c++) begin
          add_register(CARRY, $sformatf("carry register of cell (%0d, %0d)", r, c));
        end
      end
      foreach (changed_total[n]) changed_total[n] = 0;
    endfunction

    function void add_register(int kind, string text);
      names.push_back(text);
      kinds.push_back(kind);
    endfunction

    function void put_flags(bit is_loaded, bit is_changed, logic [7:0] count);
      loaded.push_back(is_loaded);
      changed.push_back(is_changed);
      edges.push_back(int'(count));
    endfunction

    // Flattens the sample in the order of the names
    function void read_flags();
      logic [ROWS-1:0] a_loaded = vif.cb.a_loaded;
      logic [ROWS-1:0] a_changed = vif.cb.a_changed;
      logic [ROWS-1:0][7:0] a_edges = vif.cb.a_edges;
      logic [COLS-1:0] b_loaded = vif.cb.b_loaded;
      logic [COLS-1:0] b_changed = vif.cb.b_changed;
      logic [COLS-1:0][7:0] b_edges = vif.cb.b_edges;
      logic [PAIRS-1:0][COLS-1:0] odd_loaded = vif.cb.odd_loaded;
      logic [PAIRS-1:0][COLS-1:0] odd_changed = vif.cb.odd_changed;
      logic [PAIRS-1:0][COLS-1:0][7:0] odd_edges = vif.cb.odd_edges;
      logic [ROWS-1:0][COLS-1:0] sum_loaded = vif.cb.sum_loaded;
      logic [ROWS-1:0][COLS-1:0] sum_changed = vif.cb.sum_changed;
      logic [ROWS-1:0][COLS-1:0][7:0] sum_edges = vif.cb.sum_edges;
      logic [ROWS-1:0][COLS-1:0] carry_loaded = vif.cb.carry_loaded;
      logic [ROWS-1:0][COLS-1:0] carry_changed = vif.cb.carry_changed;
      logic [ROWS-1:0][COLS-1:0][7:0] carry_edges = vif.cb.carry_edges;
      loaded.delete();
      changed.delete();
      edges.delete();
      for (int r = 0; r < ROWS; r++) put_flags(a_loaded[r], a_changed[r], a_edges[r]);
      for (int c = 0; c < COLS; c++) put_flags(b_loaded[c], b_changed[c], b_edges[c]);
      for (int p = 0; p < PAIRS; p++) begin
        for (int c = 0; c < COLS; c++) begin
          put_flags(odd_loaded[p][c], odd_changed[p][c], odd_edges[p][c]);
        end
      end
      for (int r = 0; r < ROWS; r++) begin
        for (int c = 0; c < COLS; c++) begin
          put_flags(sum_loaded[r][c], sum_changed[r][c], sum_edges[r][c]);
        end
      end
      for (int r = 0; r < ROWS; r++) begin
        for (int c = 0; c < COLS; c++) begin
          put_flags(carry_loaded[r][c], carry_changed[r][c], carry_edges[r][c]);
        end
      end
    endfunction

    function void open_window();
      if (!vif.widths_match) env.error("a scan probe is not as wide as its register");
      started        = 1'b0;
      scan_edges     = 0;
      clock_failures = 0;
      load_failures  = 0;
      foreach (changed_edges[k]) changed_edges[k] = 0;
      foreach (changed_in_window[n]) changed_in_window[n] = 1'b0;
    endfunction

    function void failure(string label, string message);
      if (clock_failures + load_failures > MESSAGES) return;
      env.error($sformatf("%s: %s", label, message));
    endfunction

    // Once a cycle. The flags describe the last clock edge, which loads every register when
    // the enable was high before it.
    function void step(string label);
      bit scan = vif.cb.scan_en;
      if (started && scan_last) begin
        read_flags();
        scan_edges++;
        for (int n = 0; n < REGISTERS; n++) begin
          if (edges[n] != 1) begin
            clock_failures++;
            failure(label, $sformatf(
                    "gated clock of the %s rose %0d times at scan edge %0d, expected once",
                    names[n],
                    edges[n],
                    scan_edges
                    ));
          end
          if (!loaded[n]) begin
            load_failures++;
            failure(label, $sformatf(
                    "%s does not hold its D input of scan edge %0d", names[n], scan_edges));
          end
          if (changed[n]) begin
            changed_edges[kinds[n]]++;
            changed_in_window[n] = 1'b1;
            changed_total[n]++;
          end
        end
      end
      started   = 1'b1;
      scan_last = scan;
    endfunction

    function void close_window(string label, int cycles);
      int kind_count  [KINDS];
      int kind_changed[KINDS];
      windows++;
      scan_edges_total += scan_edges;
      checks_total += scan_edges * REGISTERS;
      if (scan_edges != cycles) begin
        env.error($sformatf("%s: %0d scan edges checked, expected %0d", label, scan_edges, cycles));
      end
      if (clock_failures + load_failures > 0) begin
        env.error($sformatf(
                  "%s: %0d gated clock failures and %0d load failures over %0d scan edges",
                  label,
                  clock_failures,
                  load_failures,
                  scan_edges
                  ));
      end
      foreach (kind_count[k]) begin
        kind_count[k]   = 0;
        kind_changed[k] = 0;
      end
      foreach (kinds[n]) begin
        kind_count[kinds[n]]++;
        if (changed_in_window[n]) kind_changed[kinds[n]]++;
      end
      $display("scan %s: %0d scan edges, %0d registers, %0d clock and %0d load failures", label,
               scan_edges, REGISTERS, clock_failures, load_failures);
      foreach (kind_count[k]) begin
        $display("scan %s: %s registers, %0d of %0d saw D differ, at %0d register edges", label,
                 KIND_NAMES[k], kind_changed[k], kind_count[k], changed_edges[k]);
      end
    endfunction

    // A load that leaves the value as it was passes whether the register loaded or held, so
    // every register must see its D input differ from its value at some scan edge.
    function void check_changed();
      int never = 0;
      string first = "";
      foreach (changed_total[n]) begin
        if (changed_total[n] == 0) begin
          if (never == 0) first = names[n];
          never++;
        end
      end
      $display("scan probe: %0d windows, %0d scan edges, %0d register loads checked", windows,
               scan_edges_total, checks_total);
      if (never > 0) begin
        env.error(
            $sformatf(
            "%0d registers never saw D differ from their value under scan (first: %s)", never, first
            ));
      end
    endfunction
  endclass

  // IDLE UNDER SCAN
  // Scan windows after reset, after an MMA and after a LOAD, each followed by MMAs against the
  // model. The tiles and C tiles written before a window are used after it.
  class scan_idle_test extends mxu_tb_base_test;
    typedef struct packed {
      logic      ready;
      logic      issued_valid;
      id_t       issued_id;
      logic      done_valid;
      mem_done_t done;
      logic      trap_valid;
      id_t       trap_id;
      logic      result_valid;
      result_t   result;
      logic      idle;
      logic      req_valid;
      mem_req_t  req;
    } outputs_t;

    scan_probe probe;
    int reads;
    int port_cycles;

    function new(mxu_tb_env env);
      super.new(env, "scan_idle");
      probe = new(env);
    endfunction

    function outputs_t outputs();
      outputs_t o;
      o.ready        = env.s_ready;
      o.issued_valid = env.s_issued_valid;
      o.issued_id    = env.s_issued_id;
      o.done_valid   = env.s_done_valid;
      o.done         = env.s_done;
      o.trap_valid   = env.s_trap_valid;
      o.trap_id      = env.s_trap_id;
      o.result_valid = env.s_result_valid;
      o.result       = env.s_result;
      o.idle         = env.s_idle;
      o.req_valid    = env.s_req_valid;
      o.req          = env.s_req;
      return o;
    endfunction

    // Every output keeps the value it had before the window
    function void check_ports(string label, outputs_t held);
      outputs_t now = outputs();
      string moved = "";
      port_cycles++;
      if (now == held) return;
      if (now.req_valid) moved = {moved, " LSU request"};
      if (now.done_valid) moved = {moved, " done report"};
      if (now.issued_valid) moved = {moved, " issue report"};
      if (now.trap_valid) moved = {moved, " trap"};
      if (now.result_valid) moved = {moved, " result"};
      if (!now.idle) moved = {moved, " o_idle low"};
      if (now.ready != held.ready) moved = {moved, " o_uop_ready"};
      if (now.issued_id != held.issued_id) moved = {moved, " o_issued_id"};
      if (now.done != held.done) moved = {moved, " o_done"};
      if (now.trap_id != held.trap_id) moved = {moved, " o_trap_id"};
      if (now.result != held.result) moved = {moved, " o_result"};
      if (now.req != held.req) moved = {moved, " o_mem_req"};
      fail($sformatf("%s: the idle unit moved its outputs under scan:%s", label, moved));
    endfunction

    task scan_window(string label);
      outputs_t held;
      settle();
      require(env.quiet() && env.s_idle, $sformatf("%s: the unit is not idle", label));
      held = outputs();
      probe.open_window();

      // The pin follows env.scan_en a cycle later, so exactly SCAN_CYCLES clock edges see it high.
      env.scan_en = 1'b1;
      for (int n = 0; n < SCAN_CYCLES + SCAN_TAIL; n++) begin
        if (n == SCAN_CYCLES) env.scan_en = 1'b0;
        env.wait_cycles(1);
        probe.step(label);
        check_ports(label, held);
      end
      probe.close_window(label, SCAN_CYCLES);
    endtask

    function void read_c(int c);
      for (int r = 0; r < ROWS; r++) void'(env.push(mk_readc(c, r)));
      reads += ROWS;
    endfunction

    task body();
      int results;
      int cut;
      int cut_issue;
      results = env.sb.results;

      scan_window("after reset");

      // INT8 MMA after the scan
      env.load_random_tile(0, tile_image(0));
      env.load_random_tile(1, tile_image(1));
      void'(env.push(mk_zero(0)));
      void'(env.push(mk_mma(0, 0, 1, FMT_INT8)));
      read_c(0);
      settle();

      // Reset in the steps of an MMA. Datapath registers have no reset, so the operand
      // registers keep a K-slice of that MMA through the reset and into the next window.
      env.load_random_tile(6, tile_image(6));
      env.load_random_tile(7, tile_image(7));
      cut = env.push(mk_mma(1, 6, 7, FMT_INT8));
      env.wait_issue(cut, cut_issue);
      while (env.cycle < cut_issue + 8) env.wait_cycles(1);
      env.reset(2);
      scan_window("after a reset in an MMA");

      // Tiles are undefined after the reset. LOAD, ZERO and one MMA, then an FP MMA on a
      // loaded C.
      env.load_random_tile(0, tile_image(0));
      env.load_random_tile(1, tile_image(1));
      void'(env.push(mk_zero(0)));
      void'(env.push(mk_mma(0, 0, 1, FMT_INT8)));
      read_c(0);
      env.load_random_tile(2, tile_image(2));
      env.load_random_tile(3, tile_image(3));
      env.load_random_tile(9, tile_image(9));
      void'(env.push(mk_mma(1, 2, 3, FMT_E4M3)));
      read_c(1);
      scan_window("after an MMA");

      // INT4 MMA after the scan
      void'(env.push(mk_zero(3)));
      void'(env.push(mk_mma(3, 2, 3, FMT_INT4, 1, 0)));
      read_c(3);
      settle();

      // New images in the A and B tiles of the last MMA, so the operand inputs can differ from
      // the operand registers in the next window
      env.load_random_tile(2, SCAN_AREA);
      env.load_random_tile(3, SCAN_AREA + 64'h1000);
      scan_window("after a LOAD");

      // C0, C1 and C3 hold results from before the last two windows
      env.load_random_tile(4, tile_image(4));
      env.load_random_tile(5, tile_image(5));
      void'(env.push(mk_zero(2)));
      void'(env.push(mk_mma(2, 4, 5, FMT_INT8)));
      void'(env.push(mk_mma(0, 0, 1, FMT_INT8, 0, 1)));
      void'(env.push(mk_mma(1, 2, 3, FMT_E4M3)));
      for (int c = 0; c < N_C_TILES; c++) read_c(c);
      void'(env.push(mk_store(10, RESULT_AREA)));
      settle();

      for (int c = 0; c < N_C_TILES; c++) require_c_known(c, "after the scan windows");
      require(env.sb.results - results == reads, $sformatf(
              "%0d results, expected %0d", env.sb.results - results, reads));
      env.sb.compare_memory();
      require_compared(16);
      $display("scan ports: %0d cycles watched", port_cycles);
      probe.check_changed();
    endtask
  endclass

endpackage
