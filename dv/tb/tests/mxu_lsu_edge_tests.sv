// Top-level tests of LSU responses under four cycles and of addresses that use every bit.
package mxu_tb_lsu_edge_tests_pkg;
  import mxu_pkg::*;
  import mxu_ref_pkg::*;
  import mxu_tb_pkg::*;
  import mxu_tb_tests_pkg::*;
  import mxu_tb_fp_tests_pkg::*;
  import mxu_tb_meet_tests_pkg::*;
  import mxu_tb_hazard_tests_pkg::*;
  import mxu_tb_meet_port_tests_pkg::*;

  localparam int FASTEST = 1;  // a response in the cycle after its request was taken
  localparam int SLOWEST = 3;
  localparam int STREAM_OPS = 120;
  localparam int ADDR_CASES = 12;
  localparam int DRAWN_BATCHES = 3;
  localparam addr_t STORE_OFFSET = 64'h4000_0000;  // STORE rows sit 1 GiB above the LOAD rows

  // FAST LSU
  // The interface gives no shortest LSU latency, and the other tests answer in 4 cycles or
  // more. Here every response comes 1 to 3 cycles after its request was taken, through the
  // preload, the meetings of a LOAD with the ops around it, faults and two drawn streams.
  class fast_lsu_test extends meet_port_test;
    int early_rounds;  // LOADs into a C whose first row came before t+22 of the MMA on it

    function new(mxu_tb_env env);
      super.new(env, "fast_lsu");
    endfunction

    function void answer_in(int fastest, int slowest);
      env.cfg.lat_min = fastest;
      env.cfg.lat_max = slowest;
    endfunction

    function int first_response(int number);
      foreach (response_numbers[n]) begin
        if (response_numbers[n] == number) return response_cycles[n];
      end
      return -1;
    endfunction

    // An MMA, or a chain of two, on C c, then a LOAD into c from first_row, and every row
    // read back. Rows from first_row must hold the image, because the LOAD is younger.
    task c_round(int latency, int c, fmt_e fmt, int first_row, bit chain);
      row_data_t rows[ROWS];
      addr_t base = next_image();
      int mma;
      int load;
      int reads[$];
      int landed;
      string shape = "one";
      string what;
      if (chain) shape = "a chain of";
      what = $sformatf("LOAD of C%0d from row %0d behind %s %s, latency %0d", c, first_row, shape,
                       fmt.name(), latency);

      answer_in(latency, latency);
      write_image(base, rows);
      mma = env.push(mk_mma(c, 0, 1, fmt, 1'($urandom), 1'($urandom)));
      if (chain) mma = env.push(mk_mma(c, 2, 3, fmt, 1'($urandom), 1'($urandom)));
      load = env.push(mk_load(N_IN_TILES + c, base, 64, first_row));
      read_all(c, reads);
      settle();

      require_c_known(c, what);
      for (int r = first_row; r < ROWS; r++) begin
        expect_row(reads[r], rows[r], $sformatf("%s, row %0d", what, r));
      end
      landed = first_response(load) - issued_at(mma);
      require(first_response(load) >= 0, $sformatf("%s: no response seen", what));
      if (first_response(load) >= 0 && landed < MMA_TO_C_READABLE) early_rounds++;
      $display("%s: LOAD issued at t+%0d, first row at t+%0d", what, issued_at(load) - issued_at(mma),
               landed);
    endtask

    // LOAD into the A tile of the MMA ahead of it, then an MMA that reads the new rows
    task war_round(int latency);
      int mma;
      int load;
      answer_in(latency, latency);
      mma  = env.push(mk_mma(3, 2, 3, FMT_INT8));
      load = env.push(mk_load(2, fresh_image()));
      void'(env.push(mk_mma(0, 2, 3, FMT_INT4, 0, 1)));
      read_rows(3);
      read_rows(0);
      settle();
      require_c_known(3, $sformatf("MMA ahead of a LOAD of its A tile, latency %0d", latency));
      require_c_known(0, $sformatf("MMA behind a LOAD of its A tile, latency %0d", latency));
      $display("LOAD of the A tile of an MMA, latency %0d: issued at t+%0d, first row at t+%0d",
               latency, issued_at(load) - issued_at(mma), first_response(load) - issued_at(mma));
    endtask

    // One-row LOAD of a B tile with the MMA that reads it right behind
    task raw_round(int latency);
      answer_in(latency, latency);
      void'(env.push(mk_load(4, fresh_image(), 64, ROWS - 1)));
      void'(env.push(mk_mma(1, 5, 4, FMT_INT8, 1, 0)));
      read_rows(1);
      settle();
      require_c_known(1, $sformatf("MMA behind a one-row LOAD, latency %0d", latency));
    endtask

    // Two LOADs into one tile, the younger from row 8, then a reader of the tile
    task two_loads_round(int latency);
      answer_in(latency, latency);
      void'(env.push(mk_load(6, fresh_image())));
      void'(env.push(mk_load(6, fresh_image(), 64, 8)));
      void'(env.push(mk_mma(2, 6, 7, FMT_INT8)));
      read_rows(2);
      settle();
      require_c_known(2, $sformatf("MMA behind two LOADs of its tile, latency %0d", latency));
    endtask

    // STORE of a C, then a LOAD of the same rows into an input tile and an MMA on it
    task store_load_round(int latency);
      addr_t area = result_area();
      answer_in(latency, latency);
      void'(env.push(mk_store(N_IN_TILES + 3, area)));
      void'(env.push(mk_load(7, area)));
      void'(env.push(mk_mma(0, 7, 1, FMT_INT8)));
      read_rows(0);
      settle();
      require_known(7, $sformatf("LOAD of rows that a STORE wrote, latency %0d", latency));
      require_c_known(0, $sformatf("MMA on rows that a STORE wrote, latency %0d", latency));
    endtask

    // Six one-row LOADs in a row, so that contexts and tags come free within a few cycles
    task context_round(int latency);
      answer_in(latency, latency);
      for (int t = 0; t < 6; t++) void'(env.push(mk_load(t, fresh_image(), 64, ROWS - 1)));
      void'(env.push(mk_mma(3, 0, 5, FMT_INT8)));
      read_rows(3);
      settle();
      require_c_known(3, $sformatf("MMA behind six one-row LOADs, latency %0d", latency));
    endtask

    // A LOAD whose row 0 faults while its later rows are still going out, with a reader of
    // the tile and unrelated ops behind it
    task load_fault_round(int latency);
      addr_t base = fresh_image();
      int load;
      int traps = env.trap_cycles.size();
      answer_in(latency, latency);
      env.lsu.add_fault(base, 4'd6);
      load = env.push(mk_load(5, base));
      void'(env.push(mk_mma(1, 5, 0, FMT_INT8)));
      void'(env.push(mk_zero(3)));
      read_rows(1);
      settle();
      require(env.trap_cycles.size() == traps + 1, $sformatf(
              "LOAD faulting on row 0, latency %0d: %0d traps", latency,
              env.trap_cycles.size() - traps));
      require(issues(load) == 2, $sformatf(
              "LOAD faulting on row 0, latency %0d: issued %0d times", latency, issues(load)));
      require_c_known(1, $sformatf("MMA behind a faulted LOAD, latency %0d", latency));
    endtask

    // A STORE of a C whose row 0 faults, with a LOAD into that C behind it
    task store_fault_round(int latency);
      addr_t area = result_area();
      int store;
      int traps = env.trap_cycles.size();
      answer_in(latency, latency);
      env.lsu.add_fault(area, 4'd9);
      store = env.push(mk_store(N_IN_TILES + 2, area));
      void'(env.push(mk_load(N_IN_TILES + 2, fresh_image())));
      read_rows(2);
      settle();
      require(env.trap_cycles.size() == traps + 1, $sformatf(
              "STORE faulting on row 0, latency %0d: %0d traps", latency,
              env.trap_cycles.size() - traps));
      require(issues(store) == 2, $sformatf(
              "STORE faulting on row 0, latency %0d: issued %0d times", latency, issues(store)));
      require_c_known(2, $sformatf("LOAD behind a faulted STORE of its C, latency %0d", latency));
    endtask

    // A drawn op, and for a LOAD a drawn image in every byte that the model does not know
    function void push_drawn();
      if (env.item.randomize() == 0) begin
        fail($sformatf("draw %0d of the micro-op failed", env.item.draws));
        return;
      end
      if (env.item.kind == OP_LOAD) begin
        env.payload.c_tile = int'(env.item.tile) >= N_IN_TILES;
        if (env.payload.randomize() == 0) fail("no tile image could be drawn");
      end
      void'(env.push_item());
    endfunction

    task body();
      int traps;
      int flushes;
      answer_in(FASTEST, SLOWEST);
      begin_test();

      // LOADS INTO A C BEHIND AN MMA ON IT
      c_round(1, 0, FMT_INT8, 0, 1'b0);
      c_round(1, 1, FMT_E4M3, ROWS - 1, 1'b0);
      c_round(1, 2, FMT_INT4, 8, 1'b1);
      c_round(2, 3, FMT_INT8, ROWS - 1, 1'b1);
      c_round(2, 0, FMT_E5M2, 0, 1'b0);
      c_round(3, 1, FMT_INT8, ROWS - 1, 1'b0);
      c_round(3, 2, FMT_E4M3, 8, 1'b0);

      // OTHER MEETINGS
      for (int latency = FASTEST; latency <= SLOWEST; latency++) begin
        war_round(latency);
        raw_round(latency);
        two_loads_round(latency);
        store_load_round(latency);
        context_round(latency);
        load_fault_round(latency);
        store_fault_round(latency);
      end

      // DRAWN STREAMS
      // Responses due in one cycle go out in random order, so rows are also reordered.
      answer_in(FASTEST, SLOWEST);
      env.cfg.req_ready_pct = 80;
      for (int n = 0; n < STREAM_OPS; n++) push_drawn();
      settle();

      // The same with faults and flushes of the core's own, and halfway a LOAD whose row 7
      // faults, so that the stream traps at least once whatever the draws
      traps   = env.trap_cycles.size();
      flushes = env.core.flushes - env.core.trap_flushes;
      env.cfg.req_ready_pct   = 100;
      env.cfg.fault_per_mille = 20;
      env.cfg.flush_per_mille = 5;
      for (int n = 0; n < STREAM_OPS; n++) begin
        if (n == STREAM_OPS / 2) begin
          addr_t base = fresh_image();
          env.lsu.add_fault(base + addr_t'(7 * ROW_BYTES), 4'd4);
          void'(env.push(mk_load(4, base)));
        end
        push_drawn();
      end
      settle();
      env.cfg.fault_per_mille = 0;
      env.cfg.flush_per_mille = 0;
      $display("faulting stream: %0d traps, %0d flushes of the core's own",
               env.trap_cycles.size() - traps, env.core.flushes - env.core.trap_flushes - flushes);
      require(env.trap_cycles.size() > traps, "no trap in the faulting stream");
      require(env.core.flushes - env.core.trap_flushes > flushes,
              "no flush of the core's own in the faulting stream");

      $display("LOADs into a C whose first row came before t+%0d of the MMA: %0d",
               MMA_TO_C_READABLE, early_rounds);
      foreach (env.lsu.latency_count[latency]) begin
        $display("latency %0d: %0d requests", latency, env.lsu.latency_count[latency]);
        require(latency >= FASTEST && latency <= SLOWEST, $sformatf(
                "a request was answered after %0d cycles", latency));
      end
      for (int latency = FASTEST; latency <= SLOWEST; latency++) begin
        require(env.lsu.latency_count.exists(latency), $sformatf(
                "no request was answered after %0d cycles", latency));
      end
    endtask
  endclass

  // One LOAD and the STORE of its tile 1 GiB higher, with the same stride
  typedef struct {
    addr_t base;
    addr_t stride;
    int load_row;
    int store_row;  // at or above load_row, so that every stored row came from the LOAD
  } addr_shape_t;

  // ADDRESS BITS
  // The other tests keep row addresses on 32-byte boundaries and strides within 16 KiB or
  // just below zero. Here each tile is loaded with a base and stride that set other bits and
  // stored 1 GiB higher, and the stored bytes are checked against rows placed at
  // base + r x stride modulo 2^64, where a later row overwrites an earlier one.
  class addr_bits_test extends mxu_tb_base_test;
    addr_t bases[ADDR_CASES] = '{
        64'h0123_4567_89AB_CDEF,
        64'h0000_7FFF_FFFF_FFF9,  // rows cross 2^47
        64'h0000_1000_0000_0021,
        64'h0000_2000_0000_0007,
        64'h0000_3000_0000_0013,
        64'h0000_4000_0000_0001,
        64'hFFFF_F800_0000_1000,  // rows 8 to 15 wrap to the bottom of the space
        64'h0000_5000_0000_0005,
        64'h0000_6000_0000_0003,
        64'h0000_7000_0000_003F,
        64'hFFFF_FFFF_FFFF_FFFB,  // row 0 wraps inside its own bytes
        64'h0000_8008_8000_001D  // rows cross 2^47 downward
    };
    addr_t strides[ADDR_CASES] = '{
        64'd64,
        64'h41,
        64'h0000_0001_0000_0040,
        64'h0000_0000_8000_0000,
        64'h0000_0000_FFFF_FFC0,
        64'h8000_0000_0000_0000,  // even rows on one address
        64'h0000_0100_0000_0000,
        64'hFFFF_FFFF_FFFF_FFFF,
        64'd1,
        64'h7FFF_FFFF_FFFF_FFC1,
        64'hFFFF_FFFF_FFFF_FFC0,
        64'hFFFF_FFFF_0000_0000
    };
    int store_rows[ADDR_CASES] = '{0, 0, 5, 0, 0, 9, 0, 0, 15, 0, 0, 3};

    function new(mxu_tb_env env);
      super.new(env, "addr_bits");
    endfunction

    static function addr_t place(addr_t base, addr_t stride, int row);
      return base + addr_t'(row) * stride;
    endfunction

    // Any 64-bit base, and a stride that is one of a few bytes, any 64-bit value, or a
    // power of two from 2^31 up, plus or minus a few bytes
    function addr_t drawn_stride();
      addr_t noise = addr_t'($urandom_range(7, 0)) - 64'd3;
      case ($urandom_range(2, 0))
        0: return noise;
        1: return {$urandom, $urandom};
        default: return (64'd1 << $urandom_range(63, 31)) + noise;
      endcase
    endfunction

    function addr_shape_t drawn_shape();
      addr_shape_t shape;
      shape.base      = {$urandom, $urandom};
      shape.stride    = drawn_stride();
      shape.load_row  = ($urandom_range(3, 0) == 0) ? $urandom_range(ROWS - 1, 0) : 0;
      shape.store_row = $urandom_range(ROWS - 1, shape.load_row);
      return shape;
    endfunction

    // LOADs of every tile, then the STOREs, and the stored bytes against the rows
    task batch(addr_shape_t shapes[$], string what);
      logic [7:0] source[addr_t];
      logic [7:0] expected[addr_t];
      row_data_t images[N_TILES][ROWS];
      int wrong = 0;
      addr_t first_wrong = '0;

      // rows in row order, so that overlapping rows end as the last one left them
      foreach (shapes[n]) begin
        for (int r = shapes[n].load_row; r < ROWS; r++) begin
          addr_t a = place(shapes[n].base, shapes[n].stride, r);
          row_data_t d = rand_row();
          env.mem_write(a, d);
          for (int b = 0; b < ROW_BYTES; b++) source[a+addr_t'(b)] = d[8*b+:8];
        end
      end
      foreach (shapes[n]) begin
        for (int r = shapes[n].load_row; r < ROWS; r++) begin
          addr_t a = place(shapes[n].base, shapes[n].stride, r);
          for (int b = 0; b < ROW_BYTES; b++) images[n][r][8*b+:8] = source[a+addr_t'(b)];
        end
      end

      foreach (shapes[n]) begin
        void'(env.push(mk_load(n, shapes[n].base, shapes[n].stride, shapes[n].load_row)));
      end
      foreach (shapes[n]) begin
        void'(env.push(mk_store(n, shapes[n].base + STORE_OFFSET, shapes[n].stride,
                                shapes[n].store_row)));
      end
      settle();

      // in program order, so that a later STORE overwrites an earlier one
      foreach (shapes[n]) begin
        for (int r = shapes[n].store_row; r < ROWS; r++) begin
          addr_t a = place(shapes[n].base + STORE_OFFSET, shapes[n].stride, r);
          for (int b = 0; b < ROW_BYTES; b++) expected[a+addr_t'(b)] = images[n][r][8*b+:8];
        end
      end
      foreach (expected[a]) begin
        if (!env.lsu.mem.exists(a) || env.lsu.mem[a] !== expected[a]) begin
          if (wrong == 0) first_wrong = a;
          wrong++;
        end
      end
      $display("%s: %0d stored bytes checked", what, expected.size());
      require(wrong == 0, $sformatf("%s: %0d of %0d stored bytes wrong, the first at 0x%016h",
                                    what, wrong, expected.size(), first_wrong));
    endtask

    task body();
      addr_shape_t shapes[$];
      env.cfg.lat_min = 4;
      env.cfg.lat_max = 12;

      for (int n = 0; n < ADDR_CASES; n++) begin
        addr_shape_t shape;
        shape.base      = bases[n];
        shape.stride    = strides[n];
        shape.load_row  = 0;
        shape.store_row = store_rows[n];
        shapes.push_back(shape);
      end
      batch(shapes, "table");

      for (int round = 0; round < DRAWN_BATCHES; round++) begin
        shapes.delete();
        for (int n = 0; n < N_TILES; n++) shapes.push_back(drawn_shape());
        batch(shapes, $sformatf("drawn batch %0d", round));
      end

      env.sb.compare_memory();
      require_compared(ADDR_CASES * ROWS);
    endtask
  endclass

endpackage
