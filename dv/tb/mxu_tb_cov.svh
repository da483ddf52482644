typedef class mxu_tb_env;

typedef enum int {
  CHAIN_CONTINUED,
  CHAIN_FORMAT,
  CHAIN_OTHER_C,
  CHAIN_GAP,
  CHAIN_READ_C
} cov_chain_e;

typedef enum int {
  WAIT_WAR,  // LOAD into a tile an older MMA still reads
  WAIT_LOAD_A,
  WAIT_LOAD_B,
  WAIT_LOAD_C,
  WAIT_STORE,  // older STORE incomplete, or it still reads the tile the op writes
  WAIT_LOAD_ORDER,  // STORE behind an incomplete LOAD
  WAIT_VISIBLE  // READC or STORE of a C before t+22 of an MMA on it
} cov_wait_e;

typedef enum int {
  FLUSH_NO_FAULT,
  FLUSH_BEFORE_TRAP,
  FLUSH_TRAP_CYCLE,
  FLUSH_AFTER_TRAP
} cov_flush_trap_e;

typedef enum int {
  FLUSH_WITH_ISSUE,
  FLUSH_AFTER_ISSUE,
  FLUSH_QUEUED,
  FLUSH_EMPTY
} cov_flush_issue_e;

typedef enum int {
  FP8_ZERO,
  FP8_SUBNORMAL,
  FP8_NORMAL,
  FP8_MAX,
  FP8_INF,
  FP8_NAN
} cov_fp8_e;

typedef enum int {
  FP32_ZERO,
  FP32_SUBNORMAL,
  FP32_NORMAL,
  FP32_INF,
  FP32_QNAN,
  FP32_SNAN
} cov_fp32_e;

class mxu_tb_cov;
  mxu_ref_model model;
  mxu_tb_env env;

  // chain of the last INT MMA, open until the next issue
  bit chain_open;
  int chain_issue;
  c_tile_t chain_c;
  fmt_e chain_fmt;

  int last_read[N_IN_TILES];  // issue cycle of the last MMA reading the tile
  int last_issue = -1000;
  int queued;  // accepted and not issued
  bit fault_seen;  // fault response since the freeze last lifted
  bit trap_open;
  bit prev_rst_n = 1'b1;
  int faulted_ops;  // faulted done reports since the last trap
  int first_fault_issue;  // issue cycle of the first faulted op reported done
  bit younger_first;  // a faulted op reported done after a younger one

  // OP KINDS
  covergroup cg_op with function sample (op_e op);
    cp_op: coverpoint op {
      bins mma = {OP_MMA};
      bins load = {OP_LOAD};
      bins store = {OP_STORE};
      bins zero = {OP_ZERO};
      bins readc = {OP_READC};
      bins csrr = {OP_CSRR};
      bins csrw = {OP_CSRW};
      bins reserved = {OP_RSVD};
    }
  endgroup

  covergroup cg_mma with function sample (fmt_e fmt, bit a_signed, bit b_signed, bit gate);
    cp_fmt: coverpoint fmt {
      bins int8 = {FMT_INT8};
      bins int4 = {FMT_INT4};
      bins e4m3 = {FMT_E4M3};
      bins e5m2 = {FMT_E5M2};
    }
    cp_a_signed: coverpoint a_signed {bins unsigned_a = {0}; bins signed_a = {1};}
    cp_b_signed: coverpoint b_signed {bins unsigned_b = {0}; bins signed_b = {1};}
    cp_gate: coverpoint gate {bins gate_off = {0}; bins gate_on = {1};}
    x_fmt_sign: cross cp_fmt, cp_a_signed, cp_b_signed;
    x_fmt_gate: cross cp_fmt, cp_gate;
  endgroup

  covergroup cg_mem with function sample (bit write, int tile, int row, addr_t stride);
    cp_kind: coverpoint write {bins load = {0}; bins store = {1};}
    cp_tile: coverpoint tile {
      bins input_tile = {[0 : N_IN_TILES - 1]};
      bins accumulator = {[N_IN_TILES : N_TILES - 1]};
      bins reserved = {[N_TILES : 15]};
    }
    cp_row: coverpoint row {
      bins first = {0}; bins middle = {[1 : ROWS - 2]}; bins last = {ROWS - 1};
    }
    cp_stride: coverpoint stride {
      bins zero = {0};
      bins overlap = {[1 : ROW_BYTES - 1]};
      bins packed_rows = {ROW_BYTES};
      bins wide = {[ROW_BYTES + 1 : 64'h7FFF_FFFF_FFFF_FFFF]};
      bins negative = {[64'h8000_0000_0000_0000 : 64'hFFFF_FFFF_FFFF_FFFF]};
    }
    x_kind_tile: cross cp_kind, cp_tile;
    x_kind_row: cross cp_kind, cp_row;
  endgroup

  // CHAINS AND HAZARD WAITS
  covergroup cg_chain with function sample (fmt_e fmt, cov_chain_e outcome);
    cp_fmt: coverpoint fmt {bins int8 = {FMT_INT8}; bins int4 = {FMT_INT4};}
    cp_outcome: coverpoint outcome {
      bins continued = {CHAIN_CONTINUED};
      bins format_change = {CHAIN_FORMAT};
      bins other_c = {CHAIN_OTHER_C};
      bins gap = {CHAIN_GAP};
      bins read_c = {CHAIN_READ_C};
    }
    x_fmt_outcome: cross cp_fmt, cp_outcome;
  endgroup

  covergroup cg_wait with function sample (cov_wait_e reason);
    cp_reason: coverpoint reason {
      bins war = {WAIT_WAR};
      bins load_a = {WAIT_LOAD_A};
      bins load_b = {WAIT_LOAD_B};
      bins load_c = {WAIT_LOAD_C};
      bins store = {WAIT_STORE};
      bins load_order = {WAIT_LOAD_ORDER};
      bins c_visible = {WAIT_VISIBLE};
    }
  endgroup

  // FAULTS, TRAP AND FLUSH
  covergroup cg_fault with function sample (bit write, int row, bit dependent);
    cp_kind: coverpoint write {bins load = {0}; bins store = {1};}
    cp_row: coverpoint row {
      bins first = {0}; bins middle = {[1 : ROWS - 2]}; bins last = {ROWS - 1};
    }
    cp_dependent: coverpoint dependent {bins alone = {0}; bins dependent_queued = {1};}
    x_row_dependent: cross cp_row, cp_dependent;
  endgroup

  covergroup cg_trap with function sample (bit younger_first);
    cp_order: coverpoint younger_first {bins older_first = {0}; bins younger_first = {1};}
  endgroup

  covergroup cg_flush with function sample (
      cov_flush_trap_e trap, cov_flush_issue_e issue, bit offered
  );
    cp_trap: coverpoint trap {
      bins no_fault = {FLUSH_NO_FAULT};
      bins before_trap = {FLUSH_BEFORE_TRAP};
      bins trap_cycle = {FLUSH_TRAP_CYCLE};
      bins after_trap = {FLUSH_AFTER_TRAP};
    }
    cp_issue: coverpoint issue {
      bins with_issue = {FLUSH_WITH_ISSUE};
      bins after_issue = {FLUSH_AFTER_ISSUE};
      bins queued = {FLUSH_QUEUED};
      bins empty = {FLUSH_EMPTY};
    }
    cp_offer: coverpoint offered {bins no_offer = {0}; bins offer = {1};}
  endgroup

  // PORT LOAD
  covergroup cg_port with function sample (
      bit queue_full, bit backpressure, int tags, int contexts
  );
    cp_queue_full: coverpoint queue_full {bins offered_to_full = {1};}
    cp_backpressure: coverpoint backpressure {bins request_held = {1};}
    cp_tags: coverpoint tags {
      bins below_half = {[0 : OUTSTANDING_REQUESTS / 2 - 1]};
      bins above_half = {[OUTSTANDING_REQUESTS / 2 : OUTSTANDING_REQUESTS - 1]};
      bins all_tags = {OUTSTANDING_REQUESTS};
    }
    cp_contexts: coverpoint contexts {
      bins none = {0}; bins some = {[1 : MEM_IN_FLIGHT - 1]}; bins all_contexts = {MEM_IN_FLIGHT};
    }
  endgroup

  // FP8 SPECIAL VALUES
  covergroup cg_fp_operand with function sample (fmt_e fmt, bit operand_b, cov_fp8_e value);
    cp_fmt: coverpoint fmt {bins e4m3 = {FMT_E4M3}; bins e5m2 = {FMT_E5M2};}
    cp_operand: coverpoint operand_b {bins a = {0}; bins b = {1};}
    cp_class: coverpoint value {
      bins zero = {FP8_ZERO};
      bins subnormal = {FP8_SUBNORMAL};
      bins normal = {FP8_NORMAL};
      bins max = {FP8_MAX};
      bins infinity = {FP8_INF};
      bins nan = {FP8_NAN};
    }
    x_fmt_operand_class: cross cp_fmt, cp_operand, cp_class;
  endgroup

  covergroup cg_fp_c with function sample (cov_fp32_e value);
    cp_class: coverpoint value {
      bins zero = {FP32_ZERO};
      bins subnormal = {FP32_SUBNORMAL};
      bins normal = {FP32_NORMAL};
      bins infinity = {FP32_INF};
      bins qnan = {FP32_QNAN};
      bins snan = {FP32_SNAN};
    }
  endgroup

  covergroup cg_fp_flags with function sample (fmt_e fmt, bit inexact, bit invalid);
    cp_fmt: coverpoint fmt {bins e4m3 = {FMT_E4M3}; bins e5m2 = {FMT_E5M2};}
    cp_inexact: coverpoint inexact {bins exact = {0}; bins inexact = {1};}
    cp_invalid: coverpoint invalid {bins valid = {0}; bins invalid = {1};}
    x_fmt_flags: cross cp_fmt, cp_inexact, cp_invalid;
  endgroup

  // RESET
  covergroup cg_reset with function sample (bit lsu_busy);
    cp_lsu: coverpoint lsu_busy {bins lsu_idle = {0}; bins lsu_busy = {1};}
  endgroup

  covergroup cg_reset_exit with function sample (bit offered, bit lsu_busy);
    cp_offer: coverpoint offered {bins no_offer = {0}; bins offer = {1};}
    cp_lsu: coverpoint lsu_busy {bins lsu_idle = {0}; bins lsu_busy = {1};}
  endgroup

  function new(mxu_ref_model model);
    this.model    = model;
    cg_op         = new();
    cg_mma        = new();
    cg_mem        = new();
    cg_chain      = new();
    cg_wait       = new();
    cg_fault      = new();
    cg_trap       = new();
    cg_flush      = new();
    cg_port       = new();
    cg_fp_operand = new();
    cg_fp_c       = new();
    cg_fp_flags   = new();
    cg_reset      = new();
    cg_reset_exit = new();
    clear();
  endfunction

  function void clear();
    chain_open  = 1'b0;
    last_issue  = -1000;
    queued      = 0;
    fault_seen  = 1'b0;
    trap_open   = 1'b0;
    faulted_ops = 0;
    foreach (last_read[n]) last_read[n] = -1000;
  endfunction

  // ISSUE, called before the model takes the op
  function void issued(mxu_tb_op op, int cycle);
    uop_t u = op.u;
    cg_op.sample(u.op);
    chain_step(u, cycle);
    case (u.op)
      OP_MMA: begin
        cg_mma.sample(u.fmt, u.a_signed, u.b_signed, model.gate_en);
        last_read[int'(u.a_tile)] = cycle;
        last_read[int'(u.b_tile)] = cycle;
        if (u.fmt == FMT_E4M3 || u.fmt == FMT_E5M2) fp_values(u);
      end
      OP_LOAD, OP_STORE: cg_mem.sample(u.op == OP_STORE, int'(u.tile), int'(u.row), u.stride);
      default: ;
    endcase
    last_issue = cycle;
  endfunction

  // An INT MMA is continued or broken by the op that issues next.
  function void chain_step(uop_t u, int cycle);
    if (chain_open) begin
      cov_chain_e outcome = CHAIN_GAP;
      if (u.op == OP_MMA && cycle == chain_issue + STEPS) begin
        if (u.c_tile != chain_c) outcome = CHAIN_OTHER_C;
        else if (u.fmt != chain_fmt) outcome = CHAIN_FORMAT;
        else outcome = CHAIN_CONTINUED;
      end else if ((u.op == OP_READC && u.c_tile == chain_c) ||
                   (u.op == OP_STORE && u.tile == TILE_C0 + tile_t'(chain_c))) begin
        outcome = CHAIN_READ_C;
      end
      cg_chain.sample(chain_fmt, outcome);
      chain_open = 1'b0;
    end
    if (u.op == OP_MMA && (u.fmt == FMT_INT8 || u.fmt == FMT_INT4)) begin
      chain_open  = 1'b1;
      chain_issue = cycle;
      chain_c     = u.c_tile;
      chain_fmt   = u.fmt;
    end
  endfunction

  // FP8 classes present in each operand, FP32 classes of C and the op's flags
  function void fp_values(uop_t u);
    bit e5m2 = (u.fmt == FMT_E5M2);
    int c = int'(TILE_C0) + int'(u.c_tile);
    bit seen_a[FP8_NAN+1];
    bit seen_b[FP8_NAN+1];
    bit seen_c[FP32_SNAN+1];
    fflags_t flags = '0;
    for (int r = 0; r < ROWS; r++) begin
      for (int k = 0; k < ROW_BYTES; k++) begin
        if (&model.tile_known[int'(u.a_tile)][r][8*k+:8])
          seen_a[fp8_class(model.tile_data[int'(u.a_tile)][r][8*k+:8], e5m2)] = 1'b1;
        if (&model.tile_known[int'(u.b_tile)][r][8*k+:8])
          seen_b[fp8_class(model.tile_data[int'(u.b_tile)][r][8*k+:8], e5m2)] = 1'b1;
      end
      for (int j = 0; j < COLS; j++) begin
        if (&model.tile_known[c][r][WORD_W*j+:WORD_W])
          seen_c[fp32_class(model.tile_data[c][r][WORD_W*j+:WORD_W])] = 1'b1;
      end
    end
    foreach (seen_a[v]) if (seen_a[v]) cg_fp_operand.sample(u.fmt, 1'b0, cov_fp8_e'(v));
    foreach (seen_b[v]) if (seen_b[v]) cg_fp_operand.sample(u.fmt, 1'b1, cov_fp8_e'(v));
    foreach (seen_c[v]) if (seen_c[v]) cg_fp_c.sample(cov_fp32_e'(v));

    for (int i = 0; i < ROWS; i++) begin
      if (!(&model.tile_known[int'(u.a_tile)][i])) continue;
      for (int j = 0; j < COLS; j++) begin
        fflags_t element;
        if (!(&model.tile_known[int'(u.b_tile)][j]) || !(&model.tile_known[c][i][WORD_W*j+:WORD_W]))
          continue;
        void'(mxu_ref_model::fp_dot(
            model.tile_data[int'(u.a_tile)][i],
            model.tile_data[int'(u.b_tile)][j],
            model.tile_data[c][i][WORD_W*j+:WORD_W],
            e5m2,
            element
        ));
        flags.inexact |= element.inexact;
        flags.invalid |= element.invalid;
      end
    end
    cg_fp_flags.sample(u.fmt, flags.inexact, flags.invalid);
  endfunction

  static function cov_fp8_e fp8_class(logic [7:0] x, bit e5m2);
    int exponent = e5m2 ? int'(x[6:2]) : int'(x[6:3]);
    int fraction = e5m2 ? int'(x[1:0]) : int'(x[2:0]);
    if (e5m2 && exponent == 31) return fraction == 0 ? FP8_INF : FP8_NAN;
    if (!e5m2 && exponent == 15 && fraction == 7) return FP8_NAN;
    if ((e5m2 && exponent == 30 && fraction == 3) || (!e5m2 && exponent == 15 && fraction == 6))
      return FP8_MAX;
    if (exponent == 0) return fraction == 0 ? FP8_ZERO : FP8_SUBNORMAL;
    return FP8_NORMAL;
  endfunction

  static function cov_fp32_e fp32_class(logic [31:0] x);
    if (x[30:23] == 8'hFF) begin
      if (x[22:0] == '0) return FP32_INF;
      return x[22] ? FP32_QNAN : FP32_SNAN;
    end
    if (x[30:23] == 8'h00) return x[22:0] == '0 ? FP32_ZERO : FP32_SUBNORMAL;
    return FP32_NORMAL;
  endfunction

  // FAULTED DONE REPORT, called from the scoreboard
  function void mem_done(mxu_tb_op op, mem_done_t d);
    if (!d.fault || env == null) return;
    if (faulted_ops == 0) begin
      first_fault_issue = op.issue_cycle;
      younger_first     = 1'b0;
    end else if (op.issue_cycle < first_fault_issue) begin
      younger_first = 1'b1;
    end
    faulted_ops++;
    cg_fault.sample(op.u.op == OP_STORE, int'(d.row), dependent_queued(op));
  endfunction

  // A queued op that reads or writes the tile of the faulted op
  function bit dependent_queued(mxu_tb_op faulted);
    tile_t t = faulted.u.tile;
    foreach (env.core.pending_q[n]) begin
      uop_t u = env.core.pending_q[n].u;
      case (u.op)
        OP_MMA: begin
          if (t == TILE_C0 + tile_t'(u.c_tile)) return 1'b1;
          if (faulted.u.op == OP_LOAD && (t == tile_t'(u.a_tile) || t == tile_t'(u.b_tile)))
            return 1'b1;
        end
        OP_ZERO:  if (t == TILE_C0 + tile_t'(u.c_tile)) return 1'b1;
        OP_READC: if (faulted.u.op == OP_LOAD && t == TILE_C0 + tile_t'(u.c_tile)) return 1'b1;
        OP_LOAD:  if (t == u.tile) return 1'b1;
        OP_STORE: if (faulted.u.op == OP_LOAD && t == u.tile) return 1'b1;
        default:  ;
      endcase
    end
    return 1'b0;
  endfunction

  // ONCE A CYCLE, after the environment has taken the outputs
  function void sample (mxu_tb_env env);
    int cycle = env.cycle;
    this.env = env;

    if (!env.rst_n) begin
      if (prev_rst_n) cg_reset.sample(env.lsu.open_q.size() > 0 || env.lsu.rsp_valid);
      prev_rst_n = 1'b0;
      clear();
      return;
    end
    prev_rst_n = 1'b1;
    if (cycle == env.reset_end_cycle) cg_reset_exit.sample(env.core.valid, !env.lsu.idle);

    // fault responses and the trap
    if (env.lsu.rsp_valid && !env.lsu.rsp_stale && env.lsu.rsp.fault) fault_seen = 1'b1;
    if (env.core.flush) flush_point(env);
    if (env.s_trap_valid) begin
      if (faulted_ops > 1) cg_trap.sample(younger_first);
      faulted_ops = 0;
      trap_open   = 1'b1;
    end

    if (env.s_accepted) queued++;
    if (env.s_issued_op != null) queued--;
    if (env.core.flush) queued = 0;

    cg_port.sample(env.core.valid && !env.s_ready, env.s_req_valid && !env.lsu.ready,
                   outstanding_tags(env), env.sb.mem_q.size());
    waits(env);
  endfunction

  function void flush_point(mxu_tb_env env);
    cov_flush_trap_e  trap_point = FLUSH_NO_FAULT;
    cov_flush_issue_e issue_point = FLUSH_EMPTY;
    if (env.s_trap_valid) trap_point = FLUSH_TRAP_CYCLE;
    else if (trap_open) trap_point = FLUSH_AFTER_TRAP;
    else if (fault_seen) trap_point = FLUSH_BEFORE_TRAP;
    if (env.s_issued_valid) issue_point = FLUSH_WITH_ISSUE;
    else if (last_issue == env.cycle - 1) issue_point = FLUSH_AFTER_ISSUE;
    else if (queued > 0) issue_point = FLUSH_QUEUED;
    cg_flush.sample(trap_point, issue_point, env.core.valid);
    if (trap_open) begin
      trap_open  = 1'b0;
      fault_seen = 1'b0;
    end
  endfunction

  function int outstanding_tags(mxu_tb_env env);
    int tags = int'(env.lsu.rsp_valid && !env.lsu.rsp_stale);
    foreach (env.lsu.open_q[n]) if (!env.lsu.open_q[n].stale) tags++;
    return tags;
  endfunction

  // Reasons that hold the oldest queued op back, by the issue rules
  function void waits(mxu_tb_env env);
    mxu_tb_op head;
    uop_t u;
    int cycle = env.cycle;
    if (env.core.pending_q.size() == 0 || env.sb.freeze_cycle >= 0) return;
    head = env.core.pending_q[0];
    if (head.accept_cycle >= cycle) return;
    u = head.u;

    case (u.op)
      OP_MMA: begin
        foreach (env.sb.mem_q[n]) begin
          uop_t m = env.sb.mem_q[n].u;
          if (m.op == OP_LOAD && m.tile == tile_t'(u.a_tile)) cg_wait.sample(WAIT_LOAD_A);
          if (m.op == OP_LOAD && m.tile == tile_t'(u.b_tile)) cg_wait.sample(WAIT_LOAD_B);
          if (m.op == OP_LOAD && m.tile == TILE_C0 + tile_t'(u.c_tile)) cg_wait.sample(WAIT_LOAD_C);
          if (m.op == OP_STORE && m.tile == TILE_C0 + tile_t'(u.c_tile)) cg_wait.sample(WAIT_STORE);
        end
      end
      OP_ZERO: begin
        foreach (env.sb.mem_q[n]) begin
          uop_t m = env.sb.mem_q[n].u;
          if (m.op == OP_STORE && m.tile == TILE_C0 + tile_t'(u.c_tile)) cg_wait.sample(WAIT_STORE);
        end
      end
      OP_READC: begin
        if (cycle < env.sb.last_c_write[int'(u.c_tile)] + MMA_TO_C_READABLE)
          cg_wait.sample(WAIT_VISIBLE);
      end
      OP_LOAD, OP_STORE: begin
        bit store_open = 1'b0;
        bit load_open = 1'b0;
        if (int'(u.tile) >= N_TILES) return;
        foreach (env.sb.mem_q[n]) begin
          if (env.sb.mem_q[n].u.op == OP_STORE) store_open = 1'b1;
          else load_open = 1'b1;
        end
        if (store_open) cg_wait.sample(WAIT_STORE);
        if (u.op == OP_STORE && load_open) cg_wait.sample(WAIT_LOAD_ORDER);
        if (u.op == OP_LOAD && int'(u.tile) < N_IN_TILES) begin
          if (cycle < last_read[int'(u.tile)] + STEPS - 1) cg_wait.sample(WAIT_WAR);
        end
        if (u.op == OP_STORE && is_c_tile(
                u.tile
            ) && cycle < env.sb.last_c_write[int'(u.tile)-N_IN_TILES] + MMA_TO_C_READABLE) begin
          cg_wait.sample(WAIT_VISIBLE);
        end
      end
      default: ;
    endcase
  endfunction
endclass
