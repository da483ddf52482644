// Unit testbench of the command unit against a reference of the command and report rules.
module tb_att_cmd;
  import mxu_att_pkg::*;
  import mxu_att_spec_pkg::*;

  localparam longint WATCHDOG_CYCLES = 400000;
  localparam int STALL_LIMIT = 3000;  // cycles without a report while commands wait
  localparam longint NEVER = -1;
  localparam int N_CAUSES = 13;
  localparam int N_STATUS = 4;
  localparam int N_GOOD = 19;  // passing values at a rule boundary
  localparam int RANDOM_SEGMENTS = 8;
  localparam int SEGMENT_CMDS = 1000;

  typedef struct {
    longint unsigned q_addr;
    longint unsigned o_addr;
    longint unsigned bt_addr;
    longint unsigned k_base;
    longint unsigned v_base;
    int unsigned     start_token;
    int unsigned     end_token;
    int unsigned     token_stride;
    int unsigned     score_scale;
    int unsigned     out_scale;
    int unsigned     config_word;
  } desc_fields_t;

  typedef struct {
    mxu_pkg::id_t    id;
    longint unsigned desc_addr;
    desc_fields_t    fields;
    int              cause;           // reference check result, 0 when it passes
    bit              desc_fault;      // the descriptor read faults
    int              good;            // boundary value that must pass, -1 none
    int              bank;
    longint          take_cycle;
    longint          grant_cycle;
    longint          rsp_cycle;
    longint          launch_cycle;
    longint          out_done_cycle;
  } cmd_rec_t;

  typedef struct {
    int     idx;
    int     bank;
    longint due;
  } flight_t;

  typedef struct {
    int     idx;
    int     bank;
    longint at;
    flags_t flags;
  } run_t;

  typedef enum int {
    TRIGGER_NONE,
    TRIGGER_IDLE,
    TRIGGER_REQ_WAITING,
    TRIGGER_DESC_OUT,
    TRIGGER_CHECKED,
    TRIGGER_RUNNING,
    TRIGGER_QUEUE_FULL,
    TRIGGER_REPORT_DUE,
    TRIGGER_CMD_TAKEN,
    TRIGGER_REPEAT,
    N_TRIGGERS
  } trigger_e;

  // CLOCK AND DUT PORTS
  logic clk;
  logic rst_n;
  initial clk = 1'b0;
  always #5 clk = !clk;

  logic                        cmd_valid;
  logic                        cmd_ready;
  att_cmd_t                    cmd;
  logic                        abort;
  logic                        done_valid;
  att_done_t                   done;
  att_rd_req_t                 desc_req;
  logic                        desc_gnt;
  att_rd_rsp_t                 desc_rsp;
  logic          [N_BANKS-1:0] bank_clear;
  att_ctx_t      [N_BANKS-1:0] ctx;
  logic                        launch_valid;
  logic                        launch_bank;
  logic                        launch_ready;
  logic          [N_BANKS-1:0] older_busy;
  att_out_done_t               out_done;
  logic          [N_BANKS-1:0] bank_busy;
  att_fault_t    [N_BANKS-1:0] fault;
  logic                        stop_all;
  logic                        flush;
  logic                        quiet;
  logic                        idle;
  logic                        aborting;
  logic          [        2:0] queue_count;
  logic                        gnt_roll;

  // A grant follows the request in the same cycle, as from the memory unit.
  assign desc_gnt = desc_req.valid && !stop_all && gnt_roll;

  mxu_att_cmd u_cmd (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cmd_valid   (cmd_valid),
      .o_cmd_ready   (cmd_ready),
      .i_cmd         (cmd),
      .i_abort       (abort),
      .o_done_valid  (done_valid),
      .o_done        (done),
      .o_desc_req    (desc_req),
      .i_desc_gnt    (desc_gnt),
      .i_desc_rsp    (desc_rsp),
      .o_bank_clear  (bank_clear),
      .o_ctx         (ctx),
      .o_launch_valid(launch_valid),
      .o_launch_bank (launch_bank),
      .i_launch_ready(launch_ready),
      .o_older_busy  (older_busy),
      .i_out_done    (out_done),
      .i_bank_busy   (bank_busy),
      .i_fault       (fault),
      .o_stop_all    (stop_all),
      .o_flush       (flush),
      .i_quiet       (quiet),
      .o_idle        (idle),
      .o_aborting    (aborting),
      .o_queue_count (queue_count)
  );

  // KNOBS
  bit random_traffic = 0;
  int offer_rate = 60;  // percent of free cycles with a new command
  int bad_rate = 25;  // percent of random commands with a broken rule
  int desc_fault_rate = 5;  // percent of aligned commands
  int run_fault_rate = 10;  // percent of launched commands
  int gnt_rate = 70;  // percent
  int launch_rate = 70;  // percent
  int latency_min = 2;
  int latency_max = 12;
  int run_min = 2;
  int run_max = 40;
  int abort_rate = 0;  // per mille of cycles
  int reset_rate = 0;  // per mille of cycles
  trigger_e trigger = TRIGGER_NONE;

  // REFERENCE STATE
  cmd_rec_t cmds[$];
  cmd_rec_t offer;
  flags_t done_flags[int];
  cmd_rec_t directed[$];
  flight_t flights[$];
  run_t runs[$];
  int next_take;
  int next_report;
  int launch_scan;
  int bank_cmd[N_BANKS];
  longint run_from[N_BANKS];
  longint run_until[N_BANKS];
  longint fault_at[N_BANKS];
  longint desc_busy_until[N_BANKS];  // busy after the response, as a slow memory unit
  att_fault_t fault_pending[N_BANKS];
  longint report_at;
  att_done_t report_expected;
  longint launch_deadline;
  logic deadline_bank;
  int rsp_idx;
  int out_done_idx;
  bit in_abort;
  longint abort_cycle;
  longint quiet_cycle;
  longint flush_cycle;
  longint abort_end;
  longint last_out_done;
  longint cycle;
  longint last_progress;
  int reset_left;
  mxu_pkg::id_t next_id;
  int accepted_total;

  // RESULTS AND COVERAGE
  int errors;
  int reports_checked;
  int cause_seen[N_CAUSES];
  int status_seen[N_STATUS];
  int good_seen[N_GOOD];
  int trigger_seen[N_TRIGGERS];
  int launches_checked;
  int deadlines_checked;
  int full_seen;
  int resets_mid;
  int desc_fault_late;
  int abort_report_same;
  int aborted_from_queue;
  int aborted_from_bank;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) begin
      $display("error at cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic bit roll(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // FP32 VALUES FOR THE SCALE RULES
  function automatic real fp32_value(logic [31:0] bits);
    logic [63:0] wide;
    real         mag;
    if (bits[30:23] == 8'd255) begin
      wide = {bits[31], 11'h7FF, bits[22:0], 29'd0};
      return $bitstoreal(wide);
    end
    if (bits[30:23] == 8'd0) begin
      mag = real'(bits[22:0]) * (2.0 ** -149);
    end else begin
      wide = {1'b0, 11'(int'(bits[30:23]) - 127 + 1023), bits[22:0], 29'd0};
      mag  = $bitstoreal(wide);
    end
    return bits[31] ? -mag : mag;
  endfunction

  function automatic bit finite(real value);
    return (value - value) == 0.0;
  endfunction

  // REFERENCE RULES
  // Returns the cause of the first failing rule, 0 when the descriptor passes.
  function automatic int reference_cause(longint unsigned desc_addr, desc_fields_t f);
    int unsigned cfg;
    real         score;
    real         out;
    cfg   = f.config_word;
    score = fp32_value(f.score_scale);
    out   = fp32_value(f.out_scale);
    if (desc_addr % 64 != 0) return 1;
    if ((cfg % 16) == 0 || (cfg % 16) > 8) return 2;
    if (((cfg >> 4) % 4) >= 2) return 3;
    if (((cfg >> 6) % 4) >= 2 || ((cfg >> 8) % 4) >= 2 || ((cfg >> 10) % 4) >= 2) return 4;
    if (((cfg >> 13) % 8) > 4) return 5;
    if (((cfg >> 16) % 64) < 6) return 6;
    if (!(f.end_token > f.start_token)) return 7;
    if (f.q_addr % 64 != 0 || f.o_addr % 64 != 0 || f.k_base % 64 != 0 || f.v_base % 64 != 0 ||
        f.bt_addr % 4 != 0)
      return 8;
    if (f.token_stride % 64 != 0) return 9;
    if ((cfg >> 23) != 0) return 10;
    if (!finite(score)) return 11;
    if (!finite(out) || out >= 2.0 ** 126 || out <= -(2.0 ** 126)) return 12;
    return 0;
  endfunction

  // The descriptor row, byte i at bits 8i + 7 .. 8i.
  function automatic mxu_pkg::row_data_t desc_row(desc_fields_t f);
    mxu_pkg::row_data_t row;
    row          = '0;
    row[0+:64]   = f.q_addr;
    row[64+:64]  = f.o_addr;
    row[128+:64] = f.bt_addr;
    row[192+:64] = f.k_base;
    row[256+:64] = f.v_base;
    row[320+:32] = f.start_token;
    row[352+:32] = f.end_token;
    row[384+:32] = f.token_stride;
    row[416+:32] = f.score_scale;
    row[448+:32] = f.out_scale;
    row[480+:32] = f.config_word;
    return row;
  endfunction

  function automatic longint unsigned random_addr(longint unsigned align);
    longint unsigned value;
    value = {$urandom, $urandom};
    return value - (value % align);
  endfunction

  // COMMAND GENERATION
  function automatic desc_fields_t random_desc();
    desc_fields_t f;
    int unsigned  length;
    f.q_addr = random_addr(64);
    f.o_addr = random_addr(64);
    f.bt_addr = random_addr(4);
    f.k_base = random_addr(64);
    f.v_base = random_addr(64);
    length = $urandom_range(5000, 1);
    f.start_token = $urandom_range(32'hFFFF_FFFF - length, 0);
    f.end_token = f.start_token + length;
    f.token_stride = $urandom & 32'hFFFF_FFC0;
    f.score_scale = {$urandom_range(1, 0) == 1, 8'($urandom_range(254, 0)), 23'($urandom)};
    f.out_scale = {$urandom_range(1, 0) == 1, 8'($urandom_range(252, 0)), 23'($urandom)};
    f.config_word = $urandom_range(8, 1) | ($urandom_range(1, 0) << 4) |
        ($urandom_range(1, 0) << 6) | ($urandom_range(1, 0) << 8) | ($urandom_range(1, 0) << 10) |
        ($urandom_range(1, 0) << 12) | ($urandom_range(4, 0) << 13) |
        ($urandom_range(63, 6) << 16) | ($urandom_range(1, 0) << 22);
    return f;
  endfunction

  function automatic int unsigned set_field(int unsigned word, int lsb, int width, int value);
    int unsigned mask;
    mask = ((32'd1 << width) - 1) << lsb;
    return (word & ~mask) | ((value << lsb) & mask);
  endfunction

  // Variants of each rule, breaking it at its boundary.
  localparam int VARIANTS[N_CAUSES] = '{0, 6, 3, 2, 6, 3, 2, 4, 10, 3, 2, 4, 5};

  function automatic cmd_rec_t break_rule(cmd_rec_t c, int rule, int variant);
    desc_fields_t    f;
    longint unsigned addr;
    f    = c.fields;
    addr = c.desc_addr;
    case (rule)
      1: addr = addr | (64'd1 << variant);
      2: f.config_word = set_field(f.config_word, 0, 4, variant == 0 ? 0 : (variant == 1 ? 9 : 15));
      3: f.config_word = set_field(f.config_word, 4, 2, 2 + variant);
      4: f.config_word = set_field(f.config_word, 6 + 2 * (variant / 2), 2, 2 + variant % 2);
      5: f.config_word = set_field(f.config_word, 13, 3, 5 + variant);
      6: f.config_word = set_field(f.config_word, 16, 6, variant == 0 ? 0 : 5);
      7: begin
        case (variant)
          0: f.end_token = f.start_token;
          1: f.end_token = f.start_token - 1;
          2: begin
            f.start_token = 32'hFFFF_FFFF;
            f.end_token   = 0;
          end
          default: f.end_token = 0;
        endcase
      end
      8: begin
        case (variant)
          0: f.q_addr = f.q_addr | 1;
          1: f.q_addr = f.q_addr | 32;
          2: f.o_addr = f.o_addr | 1;
          3: f.o_addr = f.o_addr | 32;
          4: f.k_base = f.k_base | 1;
          5: f.k_base = f.k_base | 32;
          6: f.v_base = f.v_base | 1;
          7: f.v_base = f.v_base | 32;
          8: f.bt_addr = f.bt_addr | 1;
          default: f.bt_addr = f.bt_addr | 2;
        endcase
      end
      9: f.token_stride = f.token_stride | (variant == 0 ? 1 : (variant == 1 ? 32 : 33));
      10: f.config_word = f.config_word | (variant == 0 ? 32'h0080_0000 : 32'h8000_0000);
      11: begin
        case (variant)
          0: f.score_scale = 32'h7F80_0000;
          1: f.score_scale = 32'hFF80_0000;
          2: f.score_scale = 32'h7FC0_0000;
          default: f.score_scale = 32'h7F80_0001;
        endcase
      end
      12: begin
        case (variant)
          0: f.out_scale = 32'h7E80_0000;
          1: f.out_scale = 32'hFE80_0000;
          2: f.out_scale = 32'h7F7F_FFFF;
          3: f.out_scale = 32'h7F80_0000;
          default: f.out_scale = 32'hFFC0_0001;
        endcase
      end
      default: ;
    endcase
    c.fields    = f;
    c.desc_addr = addr;
    return c;
  endfunction

  // Values beside each boundary that must pass.
  function automatic desc_fields_t keep_rule(desc_fields_t f, int variant);
    case (variant)
      0: f.config_word = set_field(f.config_word, 0, 4, 1);
      1: f.config_word = set_field(f.config_word, 0, 4, 8);
      2: f.config_word = set_field(f.config_word, 4, 2, 1);
      3: f.config_word = set_field(f.config_word, 6, 6, 32'b01_01_01);
      4: f.config_word = set_field(f.config_word, 13, 3, 4);
      5: f.config_word = set_field(f.config_word, 16, 6, 6);
      6: f.config_word = set_field(f.config_word, 16, 6, 63);
      7: f.end_token = f.start_token + 1;
      8: begin
        f.start_token = 0;
        f.end_token   = 32'hFFFF_FFFF;
      end
      9: f.bt_addr = f.bt_addr | 4;
      10: f.token_stride = 0;
      11: f.token_stride = 32'hFFFF_FFC0;
      12: f.score_scale = 32'h7F7F_FFFF;
      13: f.score_scale = 32'hFF7F_FFFF;
      14: f.score_scale = 32'h0000_0001;
      15: f.out_scale = 32'h7E7F_FFFF;
      16: f.out_scale = 32'hFE7F_FFFF;
      17: f.out_scale = 32'h0000_0000;
      default: f.out_scale = 32'h8000_0000;
    endcase
    return f;
  endfunction

  function automatic cmd_rec_t new_cmd(int rule, int variant, int good, bit desc_fault);
    cmd_rec_t c;
    c.desc_addr = random_addr(64);
    c.fields    = random_desc();
    c.good      = good;
    if (good >= 0) c.fields = keep_rule(c.fields, good);
    if (rule > 0) c = break_rule(c, rule, variant);
    c.cause          = reference_cause(c.desc_addr, c.fields);
    c.desc_fault     = desc_fault && (c.cause != 1);
    c.bank           = -1;
    c.take_cycle     = NEVER;
    c.grant_cycle    = NEVER;
    c.rsp_cycle      = NEVER;
    c.launch_cycle   = NEVER;
    c.out_done_cycle = NEVER;
    return c;
  endfunction

  function automatic cmd_rec_t random_cmd();
    int rule;
    int good;
    rule = 0;
    good = -1;
    if (roll(bad_rate)) begin
      rule = $urandom_range(N_CAUSES - 1, 1);
    end else if (roll(30)) begin
      good = $urandom_range(N_GOOD - 1, 0);
    end
    return new_cmd(
        rule, rule > 0 ? $urandom_range(VARIANTS[rule] - 1, 0) : 0, good, roll(desc_fault_rate)
    );
  endfunction

  // Commands that pass and reach the walker.
  function automatic bit passes(int idx);
    return cmds[idx].cause == 0 && !cmds[idx].desc_fault;
  endfunction

  function automatic bit abort_active(longint at);
    return in_abort && at > abort_cycle && (abort_end == NEVER || at < abort_end);
  endfunction

  function automatic bit occupied(int bank);
    return bank == 0 ? bank_cmd[0] >= 0 : bank_cmd[1] >= 0;
  endfunction

  // REFERENCE RESET
  function automatic void clear_model();
    cmds.delete();
    flights.delete();
    runs.delete();
    next_take       = 0;
    next_report     = 0;
    launch_scan     = 0;
    report_at       = NEVER;
    launch_deadline = NEVER;
    in_abort        = 0;
    abort_end       = NEVER;
    last_out_done   = 0;
    done_flags.delete();
    for (int b = 0; b < N_BANKS; b++) begin
      bank_cmd[b] = -1;
      run_from[b] = NEVER;
      run_until[b] = NEVER;
      fault_at[b] = NEVER;
      desc_busy_until[b] = NEVER;
    end
  endfunction

  // EXPECTED REPORT OF THE OLDEST COMMAND
  // Decides whether the head command's report is due in this cycle; it then shows
  // in the next cycle.
  function automatic void check_due();
    cmd_rec_t  h;
    int        b;
    bit        due;
    att_done_t r;
    if (report_at != NEVER || next_report >= cmds.size()) return;
    h = cmds[next_report];
    b = h.bank;
    if (b < 0) return;
    due = 0;
    r = '0;
    r.id = h.id;
    if (h.cause == 1) begin
      due      = h.take_cycle < cycle && !bank_busy[b];
      r.status = status_e'(DONE_ERROR);
      r.cause  = 4'd1;
      r.addr   = h.desc_addr;
    end else if (h.desc_fault) begin
      due      = h.rsp_cycle != NEVER && h.rsp_cycle < cycle && !bank_busy[b] && fault[b].valid;
      r.status = status_e'(DONE_FAULT);
      r.cause  = fault[b].cause;
      r.stream = fault[b].stream;
      r.addr   = fault[b].addr;
      if (due && (fault[b].stream != STREAM_DESC || fault[b].addr != h.desc_addr)) begin
        fail("bench fault record of a descriptor read");
      end
    end else if (h.cause != 0) begin
      due      = h.rsp_cycle != NEVER && h.rsp_cycle + 2 <= cycle && !bank_busy[b];
      r.status = status_e'(DONE_ERROR);
      r.cause  = 4'(h.cause);
      r.addr   = h.desc_addr;
    end else begin
      due = h.launch_cycle != NEVER && h.out_done_cycle != NEVER && !bank_busy[b];
      if (fault[b].valid) begin
        r.status = status_e'(DONE_FAULT);
        r.cause  = fault[b].cause;
        r.stream = fault[b].stream;
        r.addr   = fault[b].addr;
      end else begin
        r.status = status_e'(DONE_OK);
        r.flags  = done_flags[next_report];
      end
    end
    if (due) begin
      report_at       = cycle + 1;
      report_expected = r;
    end
  endfunction

  // REPORT CHECK
  function automatic void check_report();
    cmd_rec_t  h;
    att_done_t want;
    if (next_report >= cmds.size()) begin
      fail($sformatf("report of id %0d with no command waiting", done.id));
      return;
    end
    h = cmds[next_report];
    if (in_abort && cycle > abort_cycle + 1) begin
      want        = '0;
      want.id     = h.id;
      want.status = status_e'(DONE_ABORTED);
      if (flush_cycle == NEVER || cycle < flush_cycle + 2) begin
        fail("aborted report before the flush");
      end
      if (h.bank < 0) aborted_from_queue++;
      else aborted_from_bank++;
    end else begin
      if (report_at != cycle) begin
        fail($sformatf("report of command %0d not due (due at %0d)", next_report, report_at));
      end
      want = report_expected;
      if (in_abort && cycle == abort_cycle + 1) begin
        abort_report_same++;
        trigger_seen[TRIGGER_REPORT_DUE]++;
      end
    end
    if (done !== want) begin
      fail($sformatf(
           "report of command %0d: id %0d status %0d cause %0d stream %0d flags %0d addr %h, want id %0d status %0d cause %0d stream %0d flags %0d addr %h",
           next_report,
           done.id,
           done.status,
           done.cause,
           done.stream,
           done.flags,
           done.addr,
           want.id,
           want.status,
           want.cause,
           want.stream,
           want.flags,
           want.addr
           ));
    end
    status_seen[done.status]++;
    if (done.status == DONE_ERROR) cause_seen[h.cause]++;
    if (h.good >= 0 && done.status != DONE_ERROR && done.status != DONE_ABORTED) begin
      good_seen[h.good]++;
    end
    reports_checked++;
    if (h.bank >= 0) begin
      bank_cmd[h.bank] = -1;
    end else begin
      if (next_take != next_report) fail("queue entry reported out of order");
      next_take++;
    end
    next_report++;
    report_at     = NEVER;
    last_progress = cycle;
  endfunction

  // LEVEL CHECKS
  function automatic void check_levels();
    int queued;
    bit active;
    bit want_idle;
    bit want_older;
    queued = cmds.size() - next_take;
    active = abort_active(cycle);
    if (cmd_ready !== (!active && queued < QUEUE_DEPTH)) begin
      fail($sformatf("command ready %0d with %0d queued, abort %0d", cmd_ready, queued, active));
    end
    if (queue_count !== 3'(queued)) begin
      fail($sformatf("queue count %0d, want %0d", queue_count, queued));
    end
    if (aborting !== active || stop_all !== active) begin
      fail($sformatf("aborting %0d stop %0d, want %0d", aborting, stop_all, active));
    end
    want_idle = !active && queued == 0 && !occupied(0) && !occupied(1);
    if (idle !== want_idle) fail($sformatf("idle %0d, want %0d", idle, want_idle));
    for (int b = 0; b < N_BANKS; b++) begin
      want_older = occupied(1 - b) && (!occupied(b) || bank_cmd[1-b] < bank_cmd[b]);
      if (older_busy[b] !== want_older) begin
        fail($sformatf("older busy of bank %0d is %0d, want %0d", b, older_busy[b], want_older));
      end
    end
    if (active && (launch_valid || bank_clear != '0)) fail("launch or bank taken during an abort");
    if (launch_deadline == cycle) begin
      deadlines_checked++;
      if (!launch_valid || launch_bank !== deadline_bank) begin
        fail("launch not offered the cycle after a passing descriptor");
      end
      launch_deadline = NEVER;
    end
    if (!cmd_ready && queued == QUEUE_DEPTH && !active) full_seen++;
  endfunction

  // CONTEXT CHECK
  function automatic void check_ctx(int idx, att_ctx_t c);
    desc_fields_t f;
    int unsigned  cfg;
    f   = cmds[idx].fields;
    cfg = f.config_word;
    if (!c.valid || c.id !== cmds[idx].id || c.g !== 4'(cfg % 16) ||
        c.d128 !== (((cfg >> 4) % 4) == 1) || c.q_e5m2 !== (((cfg >> 6) % 4) == 1) ||
        c.k_e5m2 !== (((cfg >> 8) % 4) == 1) || c.v_e5m2 !== (((cfg >> 10) % 4) == 1) ||
        c.out_bf16 !== cfg[12] || c.page_code !== 3'((cfg >> 13) % 8) ||
        c.page_shift !== 6'((cfg >> 16) % 64) || c.fence !== cfg[22] || c.q_addr !== f.q_addr ||
        c.o_addr !== f.o_addr || c.bt_addr !== f.bt_addr || c.k_base !== f.k_base ||
        c.v_base !== f.v_base || c.start_token !== f.start_token ||
        c.end_token !== f.end_token || c.token_stride !== f.token_stride ||
        c.score_scale !== f.score_scale || c.out_scale !== f.out_scale) begin
      fail($sformatf("context of command %0d at launch", idx));
    end
  endfunction

  // HANDSHAKES OF THIS CYCLE
  function automatic void observe();
    int      b;
    int      x;
    int      want;
    bit      resolved;
    flight_t flight;

    if (cmd_valid && cmd_ready) begin
      cmds.push_back(offer);
      accepted_total++;
    end

    if (bank_clear != '0) begin
      if (!$onehot(bank_clear)) fail("two banks cleared in one cycle");
      b = bank_clear[1] ? 1 : 0;
      if (occupied(b)) fail($sformatf("bank %0d taken while it holds command %0d", b, bank_cmd[b]));
      if (next_take >= cmds.size()) begin
        fail("bank taken with an empty queue");
      end else begin
        bank_cmd[b]                = next_take;
        cmds[next_take].bank       = b;
        cmds[next_take].take_cycle = cycle;
        next_take++;
      end
    end

    if (desc_req.valid) begin
      b = int'(desc_req.bank);
      x = bank_cmd[b];
      if (x < 0) begin
        fail("descriptor read for an empty bank");
      end else begin
        if (desc_req.addr !== cmds[x].desc_addr) fail("descriptor read address");
        if ($isunknown(desc_req.dest)) fail("descriptor read destination unknown");
        if (cmds[x].cause == 1) fail("descriptor read of a misaligned address");
        if (cmds[x].grant_cycle != NEVER) fail("second descriptor read of a command");
        if (desc_gnt) begin
          cmds[x].grant_cycle = cycle;
          flight.idx = x;
          flight.bank = b;
          flight.due = cycle + longint'($urandom_range(latency_max, latency_min));
          flights.push_back(flight);
        end
      end
    end

    if (desc_rsp.valid) begin
      x                 = rsp_idx;
      cmds[x].rsp_cycle = cycle;
      // The launch must be offered in the next cycle when every older command is settled.
      if (passes(x) && !abort && !abort_active(cycle)) begin
        resolved = 1;
        for (int y = next_report; y < x; y++) begin
          if (passes(
                  y
              ) ? cmds[y].launch_cycle == NEVER : (
                  cmds[y].cause != 1 && (cmds[y].rsp_cycle == NEVER || cmds[y].rsp_cycle >= cycle)))
            resolved = 0;
        end
        for (int y = launch_scan; y < x; y++) begin
          if (passes(y)) resolved = 0;
        end
        if (resolved) begin
          launch_deadline = cycle + 1;
          deadline_bank   = 1'(cmds[x].bank);
        end
      end
    end

    if (launch_valid && launch_ready) begin
      b = int'(launch_bank);
      x = bank_cmd[b];
      want = launch_scan;
      while (want < cmds.size() && !passes(want)) want++;
      if (x < 0 || x != want) begin
        fail($sformatf("launch of bank %0d command %0d, want command %0d", b, x, want));
      end else begin
        if (cmds[x].rsp_cycle == NEVER || cmds[x].rsp_cycle >= cycle)
          fail("launch before the check");
        check_ctx(x, ctx[b]);
        cmds[x].launch_cycle = cycle;
        launch_scan          = x + 1;
        launches_checked++;
        schedule_run(x, b);
      end
    end

    if (out_done.valid) begin
      cmds[out_done_idx].out_done_cycle = cycle;
      done_flags[out_done_idx]          = out_done.flags;
    end
  endfunction

  // STAND-IN RUN OF A LAUNCHED COMMAND
  function automatic void schedule_run(int idx, int bank);
    longint at;
    int     tail;
    run_t   run;
    at = cycle + longint'($urandom_range(run_max, run_min));
    if (at <= last_out_done) at = last_out_done + 1;
    last_out_done   = at;
    tail            = $urandom_range(7, 0) - 1;
    run_from[bank]  = cycle + 1;
    run_until[bank] = at + longint'(tail);
    run.idx         = idx;
    run.bank        = bank;
    run.at          = at;
    run.flags       = 3'($urandom);
    runs.push_back(run);
    if (roll(run_fault_rate)) begin
      fault_at[bank]             = longint'($urandom_range(int'(at - cycle), 1)) + cycle;
      fault_pending[bank].valid  = 1'b1;
      fault_pending[bank].stream = stream_e'($urandom_range(5, 1));
      fault_pending[bank].addr   = random_addr(1);
      fault_pending[bank].cause  = 4'($urandom_range(15, 1));
    end
  endfunction

  // ABORT START AND TRIGGER COVERAGE
  function automatic void start_abort();
    bit any_req;
    bit any_out;
    bit any_checked;
    bit any_run;
    in_abort    = 1;
    abort_cycle = cycle;
    quiet_cycle = NEVER;
    flush_cycle = NEVER;
    abort_end   = NEVER;
    any_req     = desc_req.valid && !desc_gnt;
    any_out     = flights.size() > 0;
    any_checked = 0;
    any_run     = 0;
    for (int i = next_report; i < cmds.size(); i++) begin
      if (cmds[i].rsp_cycle != NEVER && cmds[i].launch_cycle == NEVER && passes(i)) any_checked = 1;
      if (cmds[i].launch_cycle != NEVER) any_run = 1;
    end
    if (cmds.size() == next_report) trigger_seen[TRIGGER_IDLE]++;
    if (any_req) trigger_seen[TRIGGER_REQ_WAITING]++;
    if (any_out) trigger_seen[TRIGGER_DESC_OUT]++;
    if (any_checked) trigger_seen[TRIGGER_CHECKED]++;
    if (any_run) trigger_seen[TRIGGER_RUNNING]++;
    if (cmds.size() - next_take == QUEUE_DEPTH) trigger_seen[TRIGGER_QUEUE_FULL]++;
    if (cmd_valid && cmd_ready) trigger_seen[TRIGGER_CMD_TAKEN]++;
    // The stand-in units finish what they hold within a few cycles.
    while (runs.size() > 0 && runs[runs.size()-1].at > cycle + 3) begin
      void'(runs.pop_back());
    end
    for (int b = 0; b < N_BANKS; b++) begin
      if (run_until[b] > cycle + 10) run_until[b] = cycle + longint'($urandom_range(10, 0));
      if (fault_at[b] > cycle + 3) fault_at[b] = NEVER;
    end
  endfunction

  // ABORT SEQUENCE CHECKS
  function automatic void check_abort();
    bit want_flush;
    int left;
    want_flush = in_abort && quiet_cycle != NEVER && cycle == quiet_cycle + 1;
    if (flush !== want_flush) fail($sformatf("flush %0d, want %0d", flush, want_flush));
    if (flush) begin
      if (flights.size() > 0) fail("bench: descriptor reads outstanding at the flush");
      flush_cycle = cycle;
      left        = cmds.size() - next_report;
      abort_end   = cycle + 1 + (left > 0 ? longint'(left) : 64'sd1);
      runs.delete();
      for (int b = 0; b < N_BANKS; b++) begin
        run_from[b]  = NEVER;
        run_until[b] = NEVER;
        fault_at[b]  = NEVER;
      end
      launch_scan = cmds.size();
    end
    if (in_abort && quiet_cycle == NEVER && cycle >= abort_cycle + 2 && quiet) begin
      quiet_cycle = cycle;
    end
    if (in_abort && flush_cycle != NEVER && cycle >= flush_cycle + 2 && next_report < cmds.size() &&
        !done_valid) begin
      fail("gap in the aborted reports");
    end
  endfunction

  // STAND-IN INPUTS FOR THE NEXT CYCLE
  task automatic drive_next();
    bit            busy_next  [N_BANKS];
    att_rd_rsp_t   rsp;
    att_out_done_t od;
    longint        next;
    bit            want_abort;
    bit            offered;
    next    = cycle + 1;
    offered = 0;

    // Command port
    if (!cmd_valid || cmd_ready) begin
      cmd_valid <= 1'b0;
      if (directed.size() > 0 && roll(offer_rate)) begin
        offer   = directed.pop_front();
        offered = 1;
      end else if (random_traffic && roll(offer_rate)) begin
        offer   = random_cmd();
        offered = 1;
      end
      if (offered) begin
        offer.id = next_id;
        next_id  = next_id + 1'b1;
        cmd_valid <= 1'b1;
        cmd       <= '{id: offer.id, desc_addr: offer.desc_addr};
      end
    end

    // Grants and walker
    gnt_roll     <= roll(gnt_rate);
    launch_ready <= roll(launch_rate);

    // Descriptor responses
    rsp = '0;
    rsp.dest = $bits(att_dest_t)'($urandom);
    rsp.data = {16{$urandom}};
    for (int i = 0; i < flights.size(); i++) begin
      if (flights[i].due <= next) begin
        rsp.valid = 1'b1;
        rsp.bank  = 1'(flights[i].bank);
        rsp.fault = cmds[flights[i].idx].desc_fault;
        if (!rsp.fault) rsp.data = desc_row(cmds[flights[i].idx].fields);
        rsp_idx = flights[i].idx;
        desc_busy_until[flights[i].bank] = next + longint'($urandom_range(3, 0));
        if (rsp.fault) begin
          // The fault record shows with the response or up to three cycles later.
          fault_at[flights[i].bank]             = next + longint'($urandom_range(3, 0));
          fault_pending[flights[i].bank].valid  = 1'b1;
          fault_pending[flights[i].bank].stream = STREAM_DESC;
          fault_pending[flights[i].bank].addr   = cmds[flights[i].idx].desc_addr;
          fault_pending[flights[i].bank].cause  = 4'($urandom_range(15, 1));
          if (fault_at[flights[i].bank] > next) desc_fault_late++;
        end
        flights.delete(i);
        break;
      end
    end
    desc_rsp <= rsp;

    // Output done reports, in launch order
    od = '0;
    if (runs.size() > 0 && runs[0].at == next) begin
      od.valid     = 1'b1;
      od.bank      = 1'(runs[0].bank);
      od.flags     = runs[0].flags;
      out_done_idx = runs[0].idx;
      void'(runs.pop_front());
    end
    out_done <= od;

    // Bank busy, quiet and fault records
    for (int b = 0; b < N_BANKS; b++) begin
      busy_next[b] = run_from[b] != NEVER && run_from[b] <= next && next <= run_until[b];
      for (int i = 0; i < flights.size(); i++) begin
        if (flights[i].bank == b) busy_next[b] = 1;
      end
      if (desc_busy_until[b] != NEVER && next <= desc_busy_until[b]) busy_next[b] = 1;
      bank_busy[b] <= busy_next[b];
      if (bank_clear[b] || flush) begin
        fault[b] <= '0;
      end else if (fault_at[b] == next) begin
        if (!fault[b].valid) fault[b] <= fault_pending[b];
        fault_at[b] = NEVER;
      end
    end
    quiet <= flights.size() == 0 && !busy_next[0] && !busy_next[1];

    // Abort, at random or at the phase asked for
    want_abort = abort_rate > 0 && $urandom_range(999, 0) < abort_rate;
    if (rst_n && trigger != TRIGGER_NONE && (!in_abort || trigger == TRIGGER_REPEAT)) begin
      case (trigger)
        TRIGGER_IDLE: want_abort = idle && !cmd_valid && directed.size() == 0;
        TRIGGER_REQ_WAITING: want_abort = desc_req.valid && !desc_gnt;
        TRIGGER_DESC_OUT: want_abort = flights.size() > 0;
        TRIGGER_CHECKED: want_abort = launch_valid && !launch_ready;
        TRIGGER_RUNNING: want_abort = runs.size() > 0;
        TRIGGER_QUEUE_FULL: want_abort = queue_count == 3'(QUEUE_DEPTH);
        TRIGGER_REPORT_DUE: begin
          want_abort = od.valid && report_at == NEVER && next_report < cmds.size() &&
              od.bank == 1'(cmds[next_report].bank) && !busy_next[od.bank];
        end
        TRIGGER_CMD_TAKEN: want_abort = offered && queue_count < 3'(2);
        default: want_abort = abort_active(cycle);
      endcase
      if (want_abort) begin
        if (trigger == TRIGGER_REPEAT) trigger_seen[TRIGGER_REPEAT]++;
        trigger = TRIGGER_NONE;
      end
    end
    abort <= rst_n && want_abort;

    // Reset
    if (reset_left > 0) begin
      reset_left--;
      rst_n <= reset_left == 0;
    end else if (reset_rate > 0 && $urandom_range(9999, 0) < reset_rate) begin
      if (cmds.size() > next_report) resets_mid++;
      reset_left = $urandom_range(4, 1);
      rst_n <= 1'b0;
    end
  endtask

  // CYCLE
  task automatic step();
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("RESULT: FAIL tb_att_cmd watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
    if (!rst_n) begin
      if (cmd_ready || done_valid) fail("command ready or report during reset");
      clear_model();
      last_progress = cycle;
      drive_next();
      desc_rsp  <= '0;
      out_done  <= '0;
      bank_busy <= '0;
      quiet     <= 1'b1;
      abort     <= 1'b0;
      for (int b = 0; b < N_BANKS; b++) fault[b] <= '0;
    end else begin
      // The last aborted report shows in the first cycle after the abort.
      if (done_valid) begin
        check_report();
      end else if (report_at == cycle) begin
        fail($sformatf("report of command %0d missing", next_report));
        report_at = NEVER;
      end
      if (in_abort && abort_end != NEVER && cycle >= abort_end) begin
        if (next_report != cmds.size()) fail("abort ended with commands unreported");
        in_abort = 0;
      end
      check_levels();
      if (abort && !abort_active(cycle)) start_abort();
      check_abort();
      observe();
      if (!abort_active(cycle)) check_due();
      if (cmds.size() > next_report && cycle - last_progress > longint'(STALL_LIMIT)) begin
        $display("RESULT: FAIL tb_att_cmd no report for %0d cycles", STALL_LIMIT);
        $fatal(1, "stall");
      end
      drive_next();
    end
  endtask

  initial begin
    rst_n        = 1'b0;
    cmd_valid    = 1'b0;
    cmd          = '0;
    abort        = 1'b0;
    desc_rsp     = '0;
    launch_ready = 1'b0;
    out_done     = '0;
    bank_busy    = '0;
    fault        = '0;
    quiet        = 1'b1;
    gnt_roll     = 1'b0;
    forever begin
      @(posedge clk);
      step();
    end
  end

  // SEQUENCE
  task automatic wait_drained();
    int quiet_for;
    quiet_for = 0;
    while (quiet_for < 20) begin
      @(posedge clk);
      if (rst_n && directed.size() == 0 && !cmd_valid && cmds.size() == next_report && !in_abort)
        quiet_for++;
      else quiet_for = 0;
    end
  endtask

  // Knobs set by the caller hold until the abort; the drain runs with the defaults.
  task automatic run_trigger(trigger_e which);
    random_traffic = 1;
    trigger        = which;
    while (trigger != TRIGGER_NONE) @(posedge clk);
    random_traffic = 0;
    default_knobs();
    wait_drained();
  endtask

  task automatic default_knobs();
    offer_rate      = 60;
    bad_rate        = 25;
    desc_fault_rate = 5;
    run_fault_rate  = 10;
    gnt_rate        = 70;
    launch_rate     = 70;
    latency_min     = 2;
    latency_max     = 12;
    run_min         = 2;
    run_max         = 40;
    abort_rate      = 0;
    reset_rate      = 0;
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    next_id = '0;
    reset_left = 3;
    clear_model();
    default_knobs();

    // One passing command, then every rule at its boundary
    directed.push_back(new_cmd(0, 0, -1, 0));
    for (int rule = 1; rule < N_CAUSES; rule++) begin
      for (int v = 0; v < VARIANTS[rule]; v++) begin
        directed.push_back(new_cmd(rule, v, -1, 0));
      end
    end
    for (int g = 0; g < N_GOOD; g++) directed.push_back(new_cmd(0, 0, g, 0));

    // Two or three broken rules at once, the first one must be reported
    for (int i = 0; i < 60; i++) begin
      cmd_rec_t c;
      int       first;
      int       second;
      first = $urandom_range(N_CAUSES - 2, 1);
      second = $urandom_range(N_CAUSES - 1, first + 1);
      c = new_cmd(second, $urandom_range(VARIANTS[second] - 1, 0), -1, 0);
      c = break_rule(c, first, $urandom_range(VARIANTS[first] - 1, 0));
      if (roll(50)) c = break_rule(c, N_CAUSES - 1, 0);
      c.cause = reference_cause(c.desc_addr, c.fields);
      if (c.cause != first) fail("bench: rule mutation did not produce the first cause");
      directed.push_back(c);
    end

    // Descriptor faults, back to back
    for (int i = 0; i < 8; i++) directed.push_back(new_cmd(0, 0, -1, 1));
    offer_rate = 100;
    launch_rate = 100;
    gnt_rate = 100;
    wait_drained();

    // Queue full with the walker stalled
    launch_rate = 0;
    for (int i = 0; i < 10; i++) directed.push_back(new_cmd(0, 0, -1, 0));
    repeat (200) @(posedge clk);
    if (full_seen == 0) fail("queue never full");
    launch_rate = 60;
    wait_drained();

    // Aborts at set phases
    default_knobs();
    offer_rate = 80;
    run_trigger(TRIGGER_RUNNING);
    gnt_rate = 0;
    run_trigger(TRIGGER_REQ_WAITING);
    latency_min = 30;
    latency_max = 60;
    run_trigger(TRIGGER_DESC_OUT);
    launch_rate = 0;
    run_trigger(TRIGGER_CHECKED);
    launch_rate = 0;
    offer_rate  = 100;
    run_trigger(TRIGGER_QUEUE_FULL);
    for (int i = 0; i < 5; i++) begin
      bad_rate        = 0;
      desc_fault_rate = 0;
      run_fault_rate  = 0;
      run_trigger(TRIGGER_REPORT_DUE);
    end
    run_trigger(TRIGGER_CMD_TAKEN);
    run_trigger(TRIGGER_IDLE);

    // A second abort pulse while the first one drains
    random_traffic = 1;
    trigger        = TRIGGER_RUNNING;
    while (trigger != TRIGGER_NONE) @(posedge clk);
    trigger = TRIGGER_REPEAT;
    repeat (50) @(posedge clk);
    trigger        = TRIGGER_NONE;
    random_traffic = 0;
    wait_drained();

    // Random traffic with aborts and resets
    random_traffic = 1;
    for (int s = 0; s < RANDOM_SEGMENTS; s++) begin
      int target;
      default_knobs();
      offer_rate      = $urandom_range(100, 20);
      gnt_rate        = $urandom_range(100, 20);
      launch_rate     = $urandom_range(100, 10);
      latency_min     = $urandom_range(6, 1);
      latency_max     = latency_min + $urandom_range(40, 0);
      run_max         = $urandom_range(80, 3);
      run_min         = $urandom_range(run_max, 2);
      desc_fault_rate = $urandom_range(15, 0);
      run_fault_rate  = $urandom_range(30, 0);
      abort_rate      = s % 2 == 0 ? 0 : $urandom_range(6, 1);
      reset_rate      = s % 3 == 2 ? $urandom_range(20, 5) : 0;
      target          = accepted_total + SEGMENT_CMDS;
      while (accepted_total < target) @(posedge clk);
    end
    random_traffic = 0;
    default_knobs();
    wait_drained();

    // COVERAGE
    for (int c = 1; c < N_CAUSES; c++) begin
      if (cause_seen[c] == 0) fail($sformatf("cause %0d never reported", c));
    end
    for (int s = 0; s < N_STATUS; s++) begin
      if (status_seen[s] == 0) fail($sformatf("status %0d never reported", s));
    end
    for (int g = 0; g < N_GOOD; g++) begin
      if (good_seen[g] == 0) fail($sformatf("boundary value %0d never passed", g));
    end
    for (int t = int'(TRIGGER_IDLE); t < int'(N_TRIGGERS); t++) begin
      if (trigger_seen[t] == 0) fail($sformatf("abort phase %0d never met", t));
    end
    if (abort_report_same == 0) fail("no report in the cycle after an abort pulse");
    if (aborted_from_queue == 0 || aborted_from_bank == 0)
      fail("aborted reports not from both banks and queue");
    if (resets_mid == 0) fail("no reset in mid-traffic");
    if (desc_fault_late == 0) fail("no late descriptor fault record");
    if (deadlines_checked == 0) fail("no launch latency checked");

    $display(
        "tb_att_cmd: %0d commands, %0d reports, %0d launches, %0d launch latencies, %0d cycles",
        accepted_total, reports_checked, launches_checked, deadlines_checked, cycle);
    $display("tb_att_cmd: status OK %0d ERROR %0d FAULT %0d ABORTED %0d, %0d resets in traffic",
             status_seen[0], status_seen[1], status_seen[2], status_seen[3], resets_mid);
    if (errors == 0) begin
      $display("RESULT: PASS tb_att_cmd");
      $finish;
    end else begin
      $display("RESULT: FAIL tb_att_cmd %0d errors", errors);
      $fatal(1, "errors");
    end
  end

endmodule
