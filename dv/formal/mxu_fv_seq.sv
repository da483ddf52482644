// Proof harness of the sequencer with free core and load-store inputs.
module mxu_fv_seq
  import mxu_pkg::*;
#(
    // The parameter shadows the package size so that reduced arrays build.
    /* verilator lint_off VARHIDDEN */
    parameter  int ROWS   = 2,
    /* verilator lint_on VARHIDDEN */
    localparam int EVENTS = 13
) (
    input logic i_clk,
    input logic i_rst_n,

    // CORE
    input logic     i_uop_valid,
    input op_e      i_op,
    input fmt_e     i_fmt,
    input logic     i_a_signed,
    input logic     i_b_signed,
    input c_tile_t  i_c_tile,
    input in_tile_t i_a_tile,
    input in_tile_t i_b_tile,
    input tile_t    i_tile,
    input row_idx_t i_row,
    input logic     i_flush,
    input logic     i_watch,      // the accepted op becomes the watched one

    // LOAD-STORE PATH
    // A completion or a fault request is passed on only when an outstanding
    // memory op can legally produce it.
    input logic  i_ctx_free,
    input logic  i_sb_free,
    input logic  i_cpl_request,
    input logic  i_cpl_write,
    input tile_t i_cpl_tile,
    input logic  i_fault_request,
    input logic  i_mem_busy,
    input id_t   i_fault_id,

    output logic [EVENTS-1:0] o_event
);

  localparam int LAST_STEP = STEPS - 1;
  localparam int LAST_ROW = ROWS - 1;
  localparam int DRAIN_AGE = SLOT_DRAIN;
  localparam int CHAIN_AGE = STEPS;
  localparam int VISIBLE_W = $clog2(SLOT_VISIBLE + 1);
  localparam int LAND_W = 2;
  localparam int QUEUED_W = $clog2(QUEUE_DEPTH + 2);
  localparam id_t WATCH_ID = 8'd1;

  // EVENTS
  localparam int EV_MMA = 0;
  localparam int EV_CHAIN = 1;
  localparam int EV_DRAIN = 2;
  localparam int EV_LOAD_IN = 3;
  localparam int EV_LOAD_C = 4;
  localparam int EV_STORE_IN = 5;
  localparam int EV_STORE_C = 6;
  localparam int EV_RESULT = 7;
  localparam int EV_CPL = 8;
  localparam int EV_TRAP = 9;
  localparam int EV_FLUSH_QUEUED = 10;
  localparam int EV_ZERO = 11;
  localparam int EV_WATCH = 12;

  typedef struct packed {
    op_e      op;
    fmt_e     fmt;
    logic     a_signed;
    logic     b_signed;
    c_tile_t  c_tile;
    in_tile_t a_tile;
    in_tile_t b_tile;
    tile_t    tile;
    row_idx_t row;
  } desc_t;

  typedef struct packed {
    logic    valid;
    c_tile_t c_tile;
    fmt_e    fmt;
  } drain_slot_t;

  typedef enum logic [1:0] {
    WATCH_IDLE,
    WATCH_QUEUED,
    WATCH_GONE  // issued or flushed, so its id never shows again
  } watch_e;

  // HARNESS STATE
  logic live_r;  // a reset has been applied
  logic [QUEUED_W-1:0] queued_r;  // accepted, neither reported issued nor flushed
  watch_e watch_r;
  logic [QUEUED_W-1:0] ahead_r;  // queued ops in front of the watched one
  desc_t watch_desc_r;
  desc_t issued_r;  // op taken from the queue head
  id_t issued_head_id_r;
  arr_ctl_t exp_arr_r;
  c_tile_t exp_arr_c_r;
  crow_rd_t exp_crow_r;
  drain_slot_t [DRAIN_AGE:1] drain_pipe_r;
  logic result_due_r;
  id_t result_id_r;
  logic result_csr_r;
  logic [N_TILES-1:0] load_pending_r;
  logic store_out_r;
  tile_t store_tile_r;
  logic [N_C_TILES-1:0][VISIBLE_W-1:0] visible_r;
  logic [N_C_TILES-1:0][LAND_W-1:0] land_r;

  // DESIGN INPUTS
  uop_t uop;
  mem_cpl_t mem_cpl;
  fault_rec_t fault_rec;
  logic cpl_legal;
  logic fault_seen;
  logic accept;

  always_comb begin
    uop          = '0;
    uop.id       = (watch_r == WATCH_IDLE) && i_watch ? WATCH_ID : '0;
    uop.op       = i_op;
    uop.fmt      = i_fmt;
    uop.a_signed = i_a_signed;
    uop.b_signed = i_b_signed;
    uop.c_tile   = i_c_tile;
    uop.a_tile   = i_a_tile;
    uop.b_tile   = i_b_tile;
    uop.tile     = i_tile;
    uop.row      = i_row;
  end

  assign cpl_legal = i_cpl_write ? store_out_r && (i_cpl_tile == store_tile_r) :
      (i_cpl_tile < tile_t'(N_TILES)) && load_pending_r[i_cpl_tile];

  always_comb begin
    mem_cpl         = '0;
    mem_cpl.valid   = i_rst_n && i_cpl_request && cpl_legal;
    mem_cpl.write   = i_cpl_write;
    mem_cpl.tile    = i_cpl_tile;
    fault_rec       = '0;
    fault_rec.valid = 1'b1;
    fault_rec.id    = i_fault_id;
  end

  assign fault_seen = i_rst_n && i_fault_request && ((|load_pending_r) || store_out_r);

  // DESIGN
  // The trap, idle and payload fields are checked by the unit and top-level tests.
  /* verilator lint_off UNUSEDSIGNAL */
  logic     uop_ready;
  logic     issued_valid;
  id_t      issued_id;
  logic     trap_valid;
  id_t      trap_id;
  logic     result_valid;
  id_t      result_id;
  logic     result_csr;
  logic     idle;
  arr_ctl_t arr_ctl;
  drain_t   drain;
  drain_t   drain_next;
  czero_t   czero;
  crow_rd_t crow_rd;
  mem_cmd_t mem_cmd;
  csr_cmd_t csr_cmd;
  status_t  status;
  /* verilator lint_on UNUSEDSIGNAL */

  mxu_seq #(
      .ROWS(ROWS)
  ) u_seq (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_uop_valid   (i_uop_valid),
      .o_uop_ready   (uop_ready),
      .i_uop         (uop),
      .i_flush       (i_flush),
      .o_issued_valid(issued_valid),
      .o_issued_id   (issued_id),
      .o_trap_valid  (trap_valid),
      .o_trap_id     (trap_id),
      .o_result_valid(result_valid),
      .o_result_id   (result_id),
      .o_result_csr  (result_csr),
      .o_idle        (idle),
      .o_arr_ctl     (arr_ctl),
      .o_drain       (drain),
      .o_drain_next  (drain_next),
      .o_czero       (czero),
      .o_crow_rd     (crow_rd),
      .o_mem_cmd     (mem_cmd),
      .i_ctx_free    (i_ctx_free),
      .i_sb_free     (i_sb_free),
      .i_mem_cpl     (mem_cpl),
      .i_fault_seen  (fault_seen),
      .i_mem_busy    (i_mem_busy),
      .i_fault_rec   (fault_rec),
      .o_csr_cmd     (csr_cmd),
      .o_status      (status)
  );

  // ISSUED OP
  desc_t issued;
  logic issue_mma;
  logic issue_load;
  logic issue_store;
  logic issue_store_in;
  logic issue_store_c;
  logic issue_zero;
  logic issue_readc;
  logic issue_csr;
  logic issue_array;
  logic issue_crow;
  logic issue_result;
  logic issue_chained;
  logic issued_int;
  logic issued_tile_ok;
  c_tile_t issued_tile_c;
  desc_t head_desc;
  logic [QUEUED_W-1:0] queued_after;  // queued ops behind the one reported this cycle

  // The slot checks take the op from the queue head in its decision cycle, and
  // the watched-op checks prove that the head is the oldest accepted op.
  always_comb begin
    head_desc.op       = u_seq.head.op;
    head_desc.fmt      = u_seq.head.fmt;
    head_desc.a_signed = u_seq.head.a_signed;
    head_desc.b_signed = u_seq.head.b_signed;
    head_desc.c_tile   = u_seq.head.c_tile;
    head_desc.a_tile   = u_seq.head.a_tile;
    head_desc.b_tile   = u_seq.head.b_tile;
    head_desc.tile     = u_seq.head.tile;
    head_desc.row      = u_seq.head.row;
  end

  assign accept = i_uop_valid && uop_ready && !i_flush;
  assign issued = issued_r;
  assign queued_after = queued_r - QUEUED_W'(issued_valid);
  assign issued_int = (issued.fmt == FMT_INT8) || (issued.fmt == FMT_INT4);
  assign issued_tile_ok = issued.tile < tile_t'(N_TILES);
  assign issued_tile_c = c_tile_t'(issued.tile - TILE_C0);

  assign issue_mma = issued_valid && (issued.op == OP_MMA);
  assign issue_load = issued_valid && (issued.op == OP_LOAD) && issued_tile_ok;
  assign issue_store = issued_valid && (issued.op == OP_STORE) && issued_tile_ok;
  assign issue_store_in = issue_store && (issued.tile < TILE_C0);
  assign issue_store_c = issue_store && (issued.tile >= TILE_C0);
  assign issue_zero = issued_valid && (issued.op == OP_ZERO);
  assign issue_readc = issued_valid && (issued.op == OP_READC);
  assign issue_csr = issued_valid && ((issued.op == OP_CSRR) || (issued.op == OP_CSRW));
  assign issue_array = issue_mma || issue_store_in;
  assign issue_crow = issue_readc || issue_store_c;
  assign issue_result = issue_readc || (issued_valid && (issued.op == OP_CSRR));

  // An INT op exactly one op length behind an INT op on the same C and format
  assign issue_chained = issue_mma && issued_int && exp_arr_r.valid && !exp_arr_r.store &&
      (exp_arr_r.step == step_t'(LAST_STEP)) && (exp_arr_r.fmt == issued.fmt) &&
      (exp_arr_c_r == issued.c_tile);

  // EXPECTED TILE-FILE PORT
  arr_ctl_t exp_arr;
  c_tile_t  exp_arr_c;

  always_comb begin
    exp_arr   = '0;
    exp_arr_c = exp_arr_c_r;
    if (issue_array) begin
      exp_arr.valid       = 1'b1;
      exp_arr.store       = issue_store_in;
      exp_arr.a_tile      = issue_store_in ? in_tile_t'(issued.tile) : issued.a_tile;
      exp_arr.b_tile      = issue_store_in ? in_tile_t'(issued.tile) : issued.b_tile;
      exp_arr.fmt         = issued.fmt;
      exp_arr.a_signed    = issued.a_signed;
      exp_arr.b_signed    = issued.b_signed;
      exp_arr.chain_start = !issue_chained;
      exp_arr_c           = issued.c_tile;
    end else if (exp_arr_r.valid && (exp_arr_r.step != step_t'(LAST_STEP))) begin
      exp_arr      = exp_arr_r;
      exp_arr.step = exp_arr_r.step + 1'b1;
    end
  end

  // EXPECTED C ROW PORT
  crow_rd_t exp_crow;

  always_comb begin
    exp_crow = '0;
    if (issue_readc) begin
      exp_crow.valid  = 1'b1;
      exp_crow.c_tile = issued.c_tile;
      exp_crow.row    = issued.row;
    end else if (issue_store_c) begin
      exp_crow.valid  = 1'b1;
      exp_crow.store  = 1'b1;
      exp_crow.c_tile = issued_tile_c;
    end else if (exp_crow_r.valid && exp_crow_r.store &&
                 (exp_crow_r.row != row_idx_t'(LAST_ROW))) begin
      exp_crow     = exp_crow_r;
      exp_crow.row = exp_crow_r.row + 1'b1;
    end
  end

  // TRACKERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r         <= 1'b1;
      queued_r       <= '0;
      watch_r        <= WATCH_IDLE;
      ahead_r        <= '0;
      exp_arr_r      <= '0;
      exp_arr_c_r    <= '0;
      exp_crow_r     <= '0;
      drain_pipe_r   <= '0;
      result_due_r   <= 1'b0;
      result_id_r    <= '0;
      result_csr_r   <= 1'b0;
      load_pending_r <= '0;
      store_out_r    <= 1'b0;
      store_tile_r   <= '0;
      visible_r      <= '0;
      land_r         <= '0;
    end else begin
      // A flush drops every queued op, and the op reported in its cycle stays.
      queued_r <= i_flush ? '0 : queued_after + QUEUED_W'(accept);

      unique case (watch_r)
        WATCH_IDLE: begin
          if (accept && i_watch) begin
            watch_r <= WATCH_QUEUED;
            ahead_r <= queued_after;
            watch_desc_r <= '{
                op: i_op,
                fmt: i_fmt,
                a_signed: i_a_signed,
                b_signed: i_b_signed,
                c_tile: i_c_tile,
                a_tile: i_a_tile,
                b_tile: i_b_tile,
                tile: i_tile,
                row: i_row
            };
          end
        end
        WATCH_QUEUED: begin
          if (issued_valid && (issued_id == WATCH_ID)) begin
            watch_r <= WATCH_GONE;
          end else if (i_flush) begin
            watch_r <= WATCH_GONE;
          end else if (issued_valid) begin
            ahead_r <= ahead_r - 1'b1;
          end
        end
        default: ;
      endcase

      if (u_seq.issue) begin
        issued_r         <= head_desc;
        issued_head_id_r <= u_seq.head.id;
      end

      exp_arr_r    <= exp_arr;
      exp_arr_c_r  <= exp_arr_c;
      exp_crow_r   <= exp_crow;

      // Drain slots by age, the chained op cancels the drain of the op ahead of it
      drain_pipe_r[1] <= '{valid: issue_mma, c_tile: issued.c_tile, fmt: issued.fmt};
      for (int age = 2; age <= DRAIN_AGE; age++) begin
        drain_pipe_r[age] <= drain_pipe_r[age-1];
      end
      if (issue_chained) begin
        drain_pipe_r[CHAIN_AGE+1].valid <= 1'b0;
      end

      result_due_r <= issue_result;
      result_id_r  <= issued_id;
      result_csr_r <= issued.op == OP_CSRR;

      // Memory ops in flight
      if (mem_cpl.valid && !mem_cpl.write) begin
        load_pending_r[mem_cpl.tile] <= 1'b0;
      end
      if (mem_cpl.valid && mem_cpl.write) begin
        store_out_r <= 1'b0;
      end
      if (mem_cmd.valid && !mem_cmd.write && (mem_cmd.tile < tile_t'(N_TILES))) begin
        load_pending_r[mem_cmd.tile] <= 1'b1;
      end
      if (mem_cmd.valid && mem_cmd.write) begin
        store_out_r  <= 1'b1;
        store_tile_r <= mem_cmd.tile;
      end

      // C write slots
      for (int c = 0; c < N_C_TILES; c++) begin
        if (issue_mma && (issued.c_tile == c_tile_t'(c))) begin
          visible_r[c] <= VISIBLE_W'(SLOT_VISIBLE - 1);
        end else if (visible_r[c] != '0) begin
          visible_r[c] <= visible_r[c] - 1'b1;
        end
        if (drain.valid && (drain.c_tile == c_tile_t'(c))) begin
          land_r[c] <= LAND_W'(SLOT_VISIBLE - SLOT_DRAIN - 1);
        end else if (land_r[c] != '0) begin
          land_r[c] <= land_r[c] - 1'b1;
        end
      end
    end
  end

  // CHECK TERMS
  logic check;
  tile_t arr_a_tile;
  tile_t arr_b_tile;
  tile_t crow_tile;
  tile_t drain_tile;
  tile_t zero_tile;
  logic load_cmd;
  logic store_cmd;
  c_tile_t load_c;

  assign check = i_rst_n && live_r;
  assign arr_a_tile = tile_t'(arr_ctl.a_tile);
  assign arr_b_tile = tile_t'(arr_ctl.b_tile);
  assign crow_tile = TILE_C0 + tile_t'(crow_rd.c_tile);
  assign drain_tile = TILE_C0 + tile_t'(drain.c_tile);
  assign zero_tile = TILE_C0 + tile_t'(czero.c_tile);
  assign load_cmd = mem_cmd.valid && !mem_cmd.write;
  assign store_cmd = mem_cmd.valid && mem_cmd.write;
  assign load_c = c_tile_t'(mem_cmd.tile - TILE_C0);

  // The proof form reads these terms, and the simulation form restates them.
  /* verilator lint_off UNUSEDSIGNAL */

  // Ordering: no read of a tile with a load in flight, no C read before its
  // older write slot, and no write that overtakes an older one.
  logic ok_arr_read;
  logic ok_crow_read;
  logic ok_drain_read;
  logic ok_zero;
  logic ok_load_cmd;
  logic ok_store_cmd;

  assign ok_arr_read = !arr_ctl.valid || (!load_pending_r[arr_a_tile] &&
                                          !load_pending_r[arr_b_tile]);
  assign ok_crow_read = !crow_rd.valid || (!load_pending_r[crow_tile] &&
                                           (visible_r[crow_rd.c_tile] == '0) &&
                                           (land_r[crow_rd.c_tile] == '0));
  assign ok_drain_read = !drain.valid || (!load_pending_r[drain_tile] &&
                                          (land_r[drain.c_tile] == '0) &&
                                          !(store_out_r && (store_tile_r == drain_tile)));
  assign ok_zero = !czero.valid || (!load_pending_r[zero_tile] &&
                                    (visible_r[czero.c_tile] == '0) &&
                                    (land_r[czero.c_tile] == '0) &&
                                    !(store_out_r && (store_tile_r == zero_tile)));
  assign ok_load_cmd = !load_cmd || (!load_pending_r[mem_cmd.tile] && !store_out_r &&
                                     ((mem_cmd.tile < TILE_C0) ||
                                      ((visible_r[load_c] == '0) && (land_r[load_c] == '0))));
  assign ok_store_cmd = !store_cmd || (!store_out_r && (load_pending_r == '0));

  // Fixed slots: every port shows exactly what the issued ops book, when they book it.
  logic ok_in_order;
  logic ok_watch_fields;
  logic ok_count;
  logic ok_ready;
  logic ok_arr_slot;
  logic ok_arr_ctl;
  logic ok_drain;
  logic ok_crow_slot;
  logic ok_crow;
  logic ok_result;
  logic ok_mem_cmd;
  logic ok_zero_cmd;
  logic ok_csr_cmd;

  // The watched op issues once, after exactly the ops accepted ahead of it.
  assign ok_in_order = !issued_valid || ((queued_r != '0) && (issued_id == issued_head_id_r) &&
      ((issued_id == WATCH_ID) ? (watch_r == WATCH_QUEUED) && (ahead_r == '0) :
                                 (watch_r != WATCH_QUEUED) || (ahead_r != '0)));
  assign ok_watch_fields = !(issued_valid && (issued_id == WATCH_ID)) || (issued == watch_desc_r);
  assign ok_count = (queued_after <= QUEUED_W'(QUEUE_DEPTH)) &&
      (QUEUED_W'(status.queue_count) == queued_after);
  assign ok_ready = uop_ready == (queued_after < QUEUED_W'(QUEUE_DEPTH));
  assign ok_arr_slot = !issue_array || !(exp_arr_r.valid && (exp_arr_r.step != step_t'(LAST_STEP)));
  assign ok_arr_ctl = (arr_ctl.valid == exp_arr.valid) &&
      (!exp_arr.valid || ((arr_ctl.store == exp_arr.store) && (arr_ctl.step == exp_arr.step) &&
                          (arr_ctl.a_tile == exp_arr.a_tile) &&
                          (arr_ctl.b_tile == exp_arr.b_tile) &&
                          (exp_arr.store || ((arr_ctl.fmt == exp_arr.fmt) &&
                                             (arr_ctl.a_signed == exp_arr.a_signed) &&
                                             (arr_ctl.b_signed == exp_arr.b_signed) &&
                                             (arr_ctl.chain_start == exp_arr.chain_start)))));
  assign ok_drain = (drain.valid == drain_pipe_r[DRAIN_AGE].valid) &&
      (!drain.valid || ((drain.c_tile == drain_pipe_r[DRAIN_AGE].c_tile) &&
                        (drain.fmt == drain_pipe_r[DRAIN_AGE].fmt)));
  assign ok_crow_slot = !issue_crow ||
      !(exp_crow_r.valid && exp_crow_r.store && (exp_crow_r.row != row_idx_t'(LAST_ROW)));
  assign ok_crow = (crow_rd.valid == exp_crow.valid) &&
      (!exp_crow.valid || ((crow_rd.store == exp_crow.store) &&
                           (crow_rd.c_tile == exp_crow.c_tile) && (crow_rd.row == exp_crow.row)));
  assign ok_result = (result_valid == result_due_r) &&
      (!result_due_r || ((result_id == result_id_r) && (result_csr == result_csr_r)));
  assign ok_mem_cmd = (mem_cmd.valid == (issue_load || issue_store)) &&
      (!mem_cmd.valid || ((mem_cmd.write == issue_store) && (mem_cmd.tile == issued.tile) &&
                          (mem_cmd.start_row == issued.row) && (mem_cmd.id == issued_id)));
  assign ok_zero_cmd = (czero.valid == issue_zero) &&
      (!czero.valid || (czero.c_tile == issued.c_tile));
  assign ok_csr_cmd = (csr_cmd.valid == issue_csr) &&
      (!csr_cmd.valid || ((csr_cmd.write == (issued.op == OP_CSRW)) &&
                          (csr_cmd.id == issued_id)));

  /* verilator lint_on UNUSEDSIGNAL */

  // QUEUE INVARIANT
  // Ties every live entry to the watched op or to none, so that the watched-op
  // checks are inductive.
  localparam int PTR_W = $clog2(QUEUE_DEPTH);

  logic watch_in_queue;
  logic [QUEUED_W-1:0] watch_position;
  logic queue_consistent;

  assign watch_in_queue = (watch_r == WATCH_QUEUED) && !(issued_valid && (issued_id == WATCH_ID));
  assign watch_position = ahead_r - QUEUED_W'(issued_valid);

  always_comb begin
    queue_consistent = (u_seq.u_queue.count_r <= 4'(QUEUE_DEPTH)) &&
        (u_seq.u_queue.write_ptr_r ==
         u_seq.u_queue.read_ptr_r + PTR_W'(u_seq.u_queue.count_r)) &&
        (4'(status.queue_count) == u_seq.u_queue.count_r) &&
        (!watch_in_queue || (watch_position < QUEUED_W'(u_seq.u_queue.count_r))) &&
        (!issued_valid || (issued_head_id_r == issued_id));
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      logic [PTR_W-1:0] position;
      logic live;
      logic watched;
      position = PTR_W'(slot) - u_seq.u_queue.read_ptr_r;
      live = 4'(position) < u_seq.u_queue.count_r;
      watched = watch_in_queue && (QUEUED_W'(position) == watch_position);
      if (live && (u_seq.u_queue.entry_r[slot].id != (watched ? WATCH_ID : '0))) begin
        queue_consistent = 1'b0;
      end
      if (live && watched && ((u_seq.u_queue.entry_r[slot].op != watch_desc_r.op) ||
                              (u_seq.u_queue.entry_r[slot].fmt != watch_desc_r.fmt) ||
                              (u_seq.u_queue.entry_r[slot].a_signed != watch_desc_r.a_signed) ||
                              (u_seq.u_queue.entry_r[slot].b_signed != watch_desc_r.b_signed) ||
                              (u_seq.u_queue.entry_r[slot].c_tile != watch_desc_r.c_tile) ||
                              (u_seq.u_queue.entry_r[slot].a_tile != watch_desc_r.a_tile) ||
                              (u_seq.u_queue.entry_r[slot].b_tile != watch_desc_r.b_tile) ||
                              (u_seq.u_queue.entry_r[slot].tile != watch_desc_r.tile) ||
                              (u_seq.u_queue.entry_r[slot].row != watch_desc_r.row))) begin
        queue_consistent = 1'b0;
      end
    end
  end

  // EVENTS
  always_comb begin
    o_event                  = '0;
    o_event[EV_MMA]          = check && issue_mma;
    o_event[EV_CHAIN]        = check && issue_chained;
    o_event[EV_DRAIN]        = check && drain.valid;
    o_event[EV_LOAD_IN]      = check && issue_load && (issued.tile < TILE_C0);
    o_event[EV_LOAD_C]       = check && issue_load && (issued.tile >= TILE_C0);
    o_event[EV_STORE_IN]     = check && issue_store_in;
    o_event[EV_STORE_C]      = check && issue_store_c;
    o_event[EV_RESULT]       = check && result_valid;
    o_event[EV_CPL]          = check && mem_cpl.valid;
    o_event[EV_TRAP]         = check && trap_valid;
    o_event[EV_FLUSH_QUEUED] = check && i_flush && (queued_after > QUEUED_W'(1));
    o_event[EV_ZERO]         = check && issue_zero;
    o_event[EV_WATCH]        = check && issued_valid && (issued_id == WATCH_ID);
  end

  // ASSERTIONS
`ifdef FORMAL
  // Proof form: one clocked expression each. Every trace starts in reset.
  logic started_r;
  initial started_r = 1'b0;
  always_ff @(posedge i_clk) started_r <= 1'b1;

  m_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

`ifdef CHECK_ORDER
  f_arr_read :
  assert property (@(posedge i_clk) !check || ok_arr_read);
  f_crow_read :
  assert property (@(posedge i_clk) !check || ok_crow_read);
  f_drain_read :
  assert property (@(posedge i_clk) !check || ok_drain_read);
  f_zero :
  assert property (@(posedge i_clk) !check || ok_zero);
  f_load_cmd :
  assert property (@(posedge i_clk) !check || ok_load_cmd);
  f_store_cmd :
  assert property (@(posedge i_clk) !check || ok_store_cmd);
`endif

`ifdef CHECK_QUEUE
  f_queue_consistent :
  assert property (@(posedge i_clk) !check || queue_consistent);
  f_in_order :
  assert property (@(posedge i_clk) !check || ok_in_order);
  f_watch_fields :
  assert property (@(posedge i_clk) !check || ok_watch_fields);
  f_count :
  assert property (@(posedge i_clk) !check || ok_count);
  f_ready :
  assert property (@(posedge i_clk) !check || ok_ready);
`endif

`ifdef CHECK_SLOTS
  f_arr_slot :
  assert property (@(posedge i_clk) !check || ok_arr_slot);
  f_arr_ctl :
  assert property (@(posedge i_clk) !check || ok_arr_ctl);
  f_drain :
  assert property (@(posedge i_clk) !check || ok_drain);
  f_crow_slot :
  assert property (@(posedge i_clk) !check || ok_crow_slot);
  f_crow :
  assert property (@(posedge i_clk) !check || ok_crow);
  f_result :
  assert property (@(posedge i_clk) !check || ok_result);
  f_mem_cmd :
  assert property (@(posedge i_clk) !check || ok_mem_cmd);
  f_zero_cmd :
  assert property (@(posedge i_clk) !check || ok_zero_cmd);
  f_csr_cmd :
  assert property (@(posedge i_clk) !check || ok_csr_cmd);
`endif

`ifdef CHECK_COVER
  // A chained op drains once, 34 cycles after the first op of its chain.
  logic chain_seen_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_seen_r <= 1'b0;
    end else if (issue_chained) begin
      chain_seen_r <= 1'b1;
    end
  end

  c_chain_drain :
  cover property (@(posedge i_clk) check && chain_seen_r && drain.valid);
  c_load_then_read :
  cover property (@(posedge i_clk) check && arr_ctl.valid && (arr_ctl.step == '0) &&
                  o_event[EV_CPL]);
  c_store_c_read :
  cover property (@(posedge i_clk) check && issue_readc && exp_crow_r.valid && exp_crow_r.store &&
                  (exp_crow_r.row == row_idx_t'(LAST_ROW)));
  c_watch_issue :
  cover property (@(posedge i_clk) check && issued_valid && (issued_id == WATCH_ID) &&
                  (watch_desc_r.op == OP_MMA) && (status.queue_count != '0));
  c_result :
  cover property (@(posedge i_clk) check && result_valid && !result_csr);
`endif

`else
  // Simulation form: the same rules as concurrent properties, slot timing
  // written with $past rather than with the harness trackers.
  int unsigned since_reset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_reset_r <= 0;
    end else if (since_reset_r < 1000) begin
      since_reset_r <= since_reset_r + 1;
    end
  end

  // ORDER
  s_arr_read :
  assert property (@(posedge i_clk) disable iff (!check)
      arr_ctl.valid |-> !load_pending_r[arr_a_tile] && !load_pending_r[arr_b_tile])
  else $fatal(1, "RESULT: FAIL tb_fv_seq s_arr_read");

  s_crow_read :
  assert property (@(posedge i_clk) disable iff (!check)
      crow_rd.valid |-> !load_pending_r[crow_tile] && visible_r[crow_rd.c_tile] == '0 &&
      land_r[crow_rd.c_tile] == '0)
  else $fatal(1, "RESULT: FAIL tb_fv_seq s_crow_read");

  s_drain_read :
  assert property (@(posedge i_clk) disable iff (!check)
      drain.valid |-> !load_pending_r[drain_tile] && land_r[drain.c_tile] == '0 &&
      !(store_out_r && store_tile_r == drain_tile))
  else $fatal(1, "RESULT: FAIL tb_fv_seq s_drain_read");

  s_zero :
  assert property (@(posedge i_clk) disable iff (!check)
      czero.valid |-> !load_pending_r[zero_tile] && visible_r[czero.c_tile] == '0 &&
      land_r[czero.c_tile] == '0 && !(store_out_r && store_tile_r == zero_tile))
  else $fatal(1, "RESULT: FAIL tb_fv_seq s_zero");

  s_load_cmd :
  assert property (@(posedge i_clk) disable iff (!check)
      load_cmd |-> !load_pending_r[mem_cmd.tile] && !store_out_r &&
      (mem_cmd.tile < TILE_C0 || (visible_r[load_c] == '0 && land_r[load_c] == '0)))
  else $fatal(1, "RESULT: FAIL tb_fv_seq s_load_cmd");

  s_store_cmd :
  assert property (@(posedge i_clk) disable iff (!check)
      store_cmd |-> !store_out_r && load_pending_r == '0)
  else $fatal(1, "RESULT: FAIL tb_fv_seq s_store_cmd");

  // SLOTS
  s_watched_once :
  assert property (@(posedge i_clk) disable iff (!check)
      issued_valid && issued_id == WATCH_ID |-> watch_r == WATCH_QUEUED && ahead_r == '0 &&
      issued == watch_desc_r)
  else $fatal(1, "RESULT: FAIL tb_fv_seq s_watched_once");

  s_watched_not_passed :
  assert property (@(posedge i_clk) disable iff (!check)
      issued_valid && issued_id != WATCH_ID && watch_r == WATCH_QUEUED |-> ahead_r != '0)
  else $fatal(1, "RESULT: FAIL tb_fv_seq s_watched_not_passed");

  s_queue_consistent :
  assert property (@(posedge i_clk) disable iff (!check) queue_consistent)
  else $fatal(1, "RESULT: FAIL tb_fv_seq s_queue_consistent");

  s_count :
  assert property (@(posedge i_clk) disable iff (!check)
      QUEUED_W'(status.queue_count) == queued_after &&
      (uop_ready == (status.queue_count < 4'(QUEUE_DEPTH))))
  else $fatal(1, "RESULT: FAIL tb_fv_seq s_count");

  s_array_start :
  assert property (@(posedge i_clk) disable iff (!check)
      issue_array |-> arr_ctl.valid && arr_ctl.step == '0 && arr_ctl.store == issue_store_in &&
      arr_ctl.a_tile == exp_arr.a_tile && arr_ctl.b_tile == exp_arr.b_tile &&
      (issue_store_in || (arr_ctl.fmt == issued.fmt && arr_ctl.chain_start == !issue_chained)))
  else $fatal(1, "RESULT: FAIL tb_fv_seq s_array_start");

  s_array_steps :
  assert property (@(posedge i_clk) disable iff (!check)
      arr_ctl.valid && arr_ctl.step != step_t'(LAST_STEP) |=>
      arr_ctl.valid && arr_ctl.step == $past(
      arr_ctl.step
  ) + 1'b1 && arr_ctl.a_tile == $past(
      arr_ctl.a_tile
  ) && arr_ctl.b_tile == $past(
      arr_ctl.b_tile
  ) && arr_ctl.fmt == $past(
      arr_ctl.fmt
  ) && arr_ctl.chain_start == $past(
      arr_ctl.chain_start
  ) && !issue_array)
  else $fatal(1, "RESULT: FAIL tb_fv_seq s_array_steps");

  s_array_no_stray :
  assert property (@(posedge i_clk) disable iff (!check)
      arr_ctl.valid && arr_ctl.step == '0 |-> issue_array)
  else $fatal(1, "RESULT: FAIL tb_fv_seq s_array_no_stray");

  s_array_stop :
  assert property (@(posedge i_clk) disable iff (!check)
      arr_ctl.valid && arr_ctl.step == step_t'(LAST_STEP) && !issue_array |=>
      !arr_ctl.valid || issue_array)
  else $fatal(1, "RESULT: FAIL tb_fv_seq s_array_stop");

  // The drain slot is 18 cycles after issue, so the history is that long.
  /* verilator lint_off TICKCOUNT */
  s_drain_slot :
  assert property (@(posedge i_clk) disable iff (!check || since_reset_r < DRAIN_AGE)
      drain.valid == ($past(
      issue_mma, DRAIN_AGE
  ) && !$past(
      issue_chained, DRAIN_AGE - CHAIN_AGE
  )))
  else $fatal(1, "RESULT: FAIL tb_fv_seq s_drain_slot");

  s_drain_fields :
  assert property (@(posedge i_clk) disable iff (!check || since_reset_r < DRAIN_AGE)
      drain.valid |-> drain.c_tile == $past(
      issued.c_tile, DRAIN_AGE
  ) && drain.fmt == $past(
      issued.fmt, DRAIN_AGE
  ))
  else $fatal(1, "RESULT: FAIL tb_fv_seq s_drain_fields");

  /* verilator lint_on TICKCOUNT */

  s_result :
  assert property (@(posedge i_clk) disable iff (!check || since_reset_r < 1) result_valid == $past(
      issue_result
  ) && (!result_valid || (result_id == $past(
      issued_id
  ) && result_csr == $past(
      issued.op == OP_CSRR
  ))))
  else $fatal(1, "RESULT: FAIL tb_fv_seq s_result");

  s_crow :
  assert property (@(posedge i_clk) disable iff (!check)
      crow_rd.valid == exp_crow.valid &&
      (!crow_rd.valid || (crow_rd.store == exp_crow.store && crow_rd.c_tile == exp_crow.c_tile &&
                          crow_rd.row == exp_crow.row)))
  else $fatal(1, "RESULT: FAIL tb_fv_seq s_crow");

  s_crow_slot :
  assert property (@(posedge i_clk) disable iff (!check)
      crow_rd.valid && crow_rd.store && crow_rd.row != row_idx_t'(LAST_ROW) |=> !issue_crow)
  else $fatal(1, "RESULT: FAIL tb_fv_seq s_crow_slot");

  s_commands :
  assert property (@(posedge i_clk) disable iff (!check)
      mem_cmd.valid == (issue_load || issue_store) && czero.valid == issue_zero &&
      csr_cmd.valid == issue_csr &&
      (!mem_cmd.valid || (mem_cmd.id == issued_id && mem_cmd.tile == issued.tile &&
                          mem_cmd.write == issue_store && mem_cmd.start_row == issued.row)) &&
      (!czero.valid || czero.c_tile == issued.c_tile) &&
      (!csr_cmd.valid || (csr_cmd.id == issued_id && csr_cmd.write == (issued.op == OP_CSRW))))
  else $fatal(1, "RESULT: FAIL tb_fv_seq s_commands");
`endif

endmodule
