// Core, load-store unit and scoreboard models of the top-level testbench.
package mxu_tb_pkg;
  import mxu_pkg::*;
  import mxu_ref_pkg::*;
  import mxu_spec_pkg::*;
  // The tests take the figures through this package.
  export mxu_spec_pkg::*;

  // MICRO-OP BUILDERS
  // Fields an op does not use are filled with random bits, since the unit must
  // ignore them.
  function automatic uop_t uop_blank(op_e op);
    logic [255:0] bits;
    uop_t u;
    for (int n = 0; n < 8; n++) bits[32*n+:32] = $urandom;
    u    = bits[$bits(uop_t)-1:0];
    u.op = op;
    return u;
  endfunction

  function automatic uop_t mk_mma(int c, int a, int b, fmt_e fmt, bit a_signed = 1,
                                  bit b_signed = 1);
    uop_t u = uop_blank(OP_MMA);
    u.c_tile   = c_tile_t'(c);
    u.a_tile   = in_tile_t'(a);
    u.b_tile   = in_tile_t'(b);
    u.fmt      = fmt;
    u.a_signed = a_signed;
    u.b_signed = b_signed;
    return u;
  endfunction

  function automatic uop_t mk_mem(op_e op, int tile, addr_t base, addr_t stride, int row);
    uop_t u = uop_blank(op);
    u.tile   = tile_t'(tile);
    u.base   = base;
    u.stride = stride;
    u.row    = row_idx_t'(row);
    return u;
  endfunction

  function automatic uop_t mk_load(int tile, addr_t base, addr_t stride = 64, int row = 0);
    return mk_mem(OP_LOAD, tile, base, stride, row);
  endfunction

  function automatic uop_t mk_store(int tile, addr_t base, addr_t stride = 64, int row = 0);
    return mk_mem(OP_STORE, tile, base, stride, row);
  endfunction

  function automatic uop_t mk_zero(int c);
    uop_t u = uop_blank(OP_ZERO);
    u.c_tile = c_tile_t'(c);
    return u;
  endfunction

  function automatic uop_t mk_readc(int c, int row);
    uop_t u = uop_blank(OP_READC);
    u.c_tile = c_tile_t'(c);
    u.row    = row_idx_t'(row);
    return u;
  endfunction

  function automatic uop_t mk_csrr(csr_addr_t a);
    uop_t u = uop_blank(OP_CSRR);
    u.csr_addr = a;
    return u;
  endfunction

  function automatic uop_t mk_csrw(csr_addr_t a, csr_data_t d);
    uop_t u = uop_blank(OP_CSRW);
    u.csr_addr  = a;
    u.csr_wdata = d;
    return u;
  endfunction

  function automatic row_data_t rand_row();
    row_data_t d;
    for (int n = 0; n < ROW_W / 32; n++) d[32*n+:32] = $urandom;
    return d;
  endfunction

  function automatic addr_t row_addr(uop_t u, int r);
    return u.base + addr_t'(r) * u.stride;
  endfunction

  function automatic bit is_c_tile(tile_t t);
    return int'(t) >= N_IN_TILES && int'(t) < N_TILES;
  endfunction

  // ONE SENT MICRO-OP
  class mxu_tb_op;
    uop_t     u;
    int       number;  // position in the test program
    int       accept_cycle                               = -1;
    int       issue_cycle                                = -1;
    bit       issued;
    bit       done;
    int       next_row;  // row of the next request
    int       open_rows;  // requests without a response
    logic     [ROWS-1:0] clean_rows;  // rows answered without a fault
    int       last_rsp_cycle                             = -1;
    bit       fault;
    row_idx_t fault_row;
    cause_t   fault_cause;

    function new(uop_t u, int number);
      this.u      = u;
      this.number = number;
    endfunction

    function bit is_mem();
      return (u.op == OP_LOAD || u.op == OP_STORE) && int'(u.tile) < N_TILES;
    endfunction

    function bit has_result();
      return u.op == OP_READC || u.op == OP_CSRR;
    endfunction

    function string show();
      return $sformatf("op %0d (id %0d %s)", number, u.id, u.op.name());
    endfunction
  endclass

  typedef struct {
    uop_t u;
    int   number;
  } prog_t;

  `include "mxu_tb_stim.svh"

  `include "mxu_tb_lsu.svh"

  `include "mxu_tb_core.svh"

  `include "mxu_tb_cov.svh"

  `include "mxu_tb_scoreboard.svh"

  `include "mxu_tb_gate.svh"

  `include "mxu_tb_env.svh"

  `include "mxu_tb_rules.svh"

  // TEST BASE
  virtual class mxu_tb_test;
    mxu_tb_env env;
    string     name;

    function new(mxu_tb_env env, string name);
      this.env  = env;
      this.name = name;
    endfunction

    pure virtual task body();

    task run();
      env.wait_cycles(6);
      body();
      env.finish();
    endtask

    function void fail(string message);
      env.error(message);
    endfunction

    function void figure(string label, real value, string unit);
      $display("FIGURE %s %s: %0.2f %s", name, label, value, unit);
    endfunction

    // Array busy over the MMAs issued since index first
    function real array_busy(int first = 0);
      int n = env.sb.mma_issues.size() - first;
      int span;
      if (n < 1) return 0.0;
      span = env.sb.mma_issues[$] - env.sb.mma_issues[first] + STEPS;
      return 100.0 * real'(STEPS * n) / real'(span);
    endfunction
  endclass

  // TEST CONSTRUCTION
  // A test class whose constructor takes the environment alone, or with the test name
  class mxu_tb_maker #(type T = mxu_tb_test);
    static function mxu_tb_test make(mxu_tb_env env);
      T test = new(env);
      return test;
    endfunction
  endclass

  class mxu_tb_named_maker #(type T = mxu_tb_test);
    static function mxu_tb_test make(mxu_tb_env env, string name);
      T test = new(env, name);
      return test;
    endfunction
  endclass

endpackage
