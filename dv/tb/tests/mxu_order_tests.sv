// Top-level tests of the LSU request order when memory ops share addresses.
package mxu_tb_order_tests_pkg;
  import mxu_pkg::*;
  import mxu_tb_pkg::*;
  import mxu_tb_tests_pkg::*;

  localparam addr_t ORDER_AREA = 64'h6000_0000;  // one 16 KiB region per round

  virtual class order_test extends fault_test;
    function new(mxu_tb_env env, string name);
      super.new(env, name);
    endfunction

    function addr_t region(int round);
      return ORDER_AREA + addr_t'(round) * 64'h4000;
    endfunction

    // Known bytes over the whole region, so every stride reads data the model knows
    function void fill_region(int round);
      for (int r = 0; r < 256; r++)
      env.mem_write(region(round) + addr_t'(r * ROW_BYTES), rand_row());
    endfunction

    function void use_tiles(int c, int a, int b);
      void'(env.push(mk_mma(c, a, b, FMT_INT8)));
      for (int r = 0; r < ROWS; r += 5) void'(env.push(mk_readc(c, r)));
    endfunction
  endclass

  // Two or three LOADs from one base, with rows that meet on one address
  class order_two_loads_test extends order_test;
    function new(mxu_tb_env env);
      super.new(env, "order_two_loads");
    endfunction

    task body();
      int shared_before;
      preload_all();
      zero_all_c();
      settle();
      shared_before = env.sb.shared_requests;

      // same stride and start row
      fill_region(0);
      void'(env.push(mk_load(0, region(0))));
      void'(env.push(mk_load(1, region(0))));
      use_tiles(0, 0, 1);
      settle();

      // strides 64 and 128, so row 2r of one is row r of the other
      fill_region(1);
      void'(env.push(mk_load(2, region(1), 64)));
      void'(env.push(mk_load(3, region(1), 128)));
      use_tiles(1, 2, 3);
      settle();

      // start rows 0 and 8
      fill_region(2);
      void'(env.push(mk_load(4, region(2), 64, 0)));
      void'(env.push(mk_load(5, region(2), 64, 8)));
      use_tiles(2, 4, 5);
      settle();

      // stride 0 beside stride 64, so every row of one meets row 0 of the other
      fill_region(3);
      void'(env.push(mk_load(6, region(3), 0)));
      void'(env.push(mk_load(7, region(3), 64)));
      use_tiles(3, 6, 7);
      settle();

      // three LOADs, with the access to one shared row faulting once
      fill_region(4);
      env.lsu.add_fault(region(4) + 5 * ROW_BYTES, 4'd6);
      void'(env.push(mk_load(0, region(4))));
      void'(env.push(mk_load(1, region(4))));
      void'(env.push(mk_load(2, region(4), 128)));
      use_tiles(0, 1, 2);
      settle();
      require_traps(1);
      check_registers();

      // LOADs into an input tile and a C tile from one base
      fill_region(5);
      void'(env.push(mk_load(3, region(5))));
      void'(env.push(mk_load(10, region(5))));
      use_tiles(2, 3, 3);
      void'(env.push(mk_readc(2, 7)));
      settle();

      // stride 0 on both, so every request is the next row of either
      fill_region(6);
      void'(env.push(mk_load(4, region(6), 0)));
      void'(env.push(mk_load(5, region(6), 0)));
      use_tiles(1, 4, 5);
      settle();

      require(env.sb.shared_requests - shared_before > 0,
              "no request was the next row of two LOADs at once");
      env.sb.compare_memory();
    endtask
  endclass

  // A LOAD and a STORE on one base, in both orders
  class order_load_store_test extends order_test;
    function new(mxu_tb_env env);
      super.new(env, "order_load_store");
    endfunction

    task body();
      preload_all();
      zero_all_c();
      settle();

      // LOAD, then a STORE over the same rows, then a LOAD that must see the STORE
      fill_region(0);
      void'(env.push(mk_load(0, region(0))));
      void'(env.push(mk_store(1, region(0))));
      void'(env.push(mk_load(2, region(0))));
      use_tiles(0, 0, 2);
      settle();

      // STORE of a C tile, then a LOAD of an input tile and a C tile from the base
      fill_region(1);
      void'(env.push(mk_store(9, region(1))));
      void'(env.push(mk_load(3, region(1))));
      void'(env.push(mk_load(11, region(1))));
      use_tiles(1, 3, 3);
      void'(env.push(mk_readc(3, 4)));
      settle();

      // different strides, so the rows of the LOAD and the STORE interleave in memory
      fill_region(2);
      void'(env.push(mk_load(4, region(2), 128)));
      void'(env.push(mk_store(5, region(2), 64)));
      void'(env.push(mk_load(6, region(2), 32)));
      use_tiles(2, 4, 6);
      settle();

      // the STORE faults on row 3, the LOAD behind it waits for the replay
      fill_region(3);
      env.lsu.add_fault(region(3) + 3 * ROW_BYTES, 4'd12);
      void'(env.push(mk_load(7, region(3))));
      void'(env.push(mk_store(0, region(3))));
      void'(env.push(mk_load(1, region(3))));
      use_tiles(3, 7, 1);
      settle();
      require_traps(1);
      check_registers();
      settle();
      env.sb.compare_memory();
      require_compared(64);
    endtask
  endclass

endpackage
