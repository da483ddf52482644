// Random simulation of the sequencer proof harness with its concurrent properties.
module tb_fv_seq;
  import mxu_pkg::*;

  localparam int HARNESS_ROWS = 2;
  localparam int CYCLES = 40000;
  localparam int STALL_LIMIT = 3000;
  localparam int RESET_EVERY = 2000;
  localparam int EVENTS = 13;

  logic clk;
  logic rst_n = 1'b0;
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // HARNESS INPUTS
  logic uop_valid = 1'b0;
  op_e op = OP_MMA;
  fmt_e fmt = FMT_INT8;
  logic a_signed = 1'b0;
  logic b_signed = 1'b0;
  c_tile_t c_tile = '0;
  in_tile_t a_tile = '0;
  in_tile_t b_tile = '0;
  tile_t tile = '0;
  row_idx_t row = '0;
  logic flush = 1'b0;
  logic watch = 1'b0;
  logic ctx_free = 1'b1;
  logic sb_free = 1'b1;
  logic cpl_request = 1'b0;
  logic cpl_write = 1'b0;
  tile_t cpl_tile = '0;
  logic fault_request = 1'b0;
  logic mem_busy = 1'b0;
  id_t fault_id = '0;
  logic [EVENTS-1:0] event_hit;

  mxu_fv_seq #(
      .ROWS(HARNESS_ROWS)
  ) u_harness (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_uop_valid    (uop_valid),
      .i_op           (op),
      .i_fmt          (fmt),
      .i_a_signed     (a_signed),
      .i_b_signed     (b_signed),
      .i_c_tile       (c_tile),
      .i_a_tile       (a_tile),
      .i_b_tile       (b_tile),
      .i_tile         (tile),
      .i_row          (row),
      .i_flush        (flush),
      .i_watch        (watch),
      .i_ctx_free     (ctx_free),
      .i_sb_free      (sb_free),
      .i_cpl_request  (cpl_request),
      .i_cpl_write    (cpl_write),
      .i_cpl_tile     (cpl_tile),
      .i_fault_request(fault_request),
      .i_mem_busy     (mem_busy),
      .i_fault_id     (fault_id),
      .o_event        (event_hit)
  );

  // STIMULUS
  function automatic op_e pick_op();
    int unsigned draw;
    draw = $urandom_range(99);
    if (draw < 40) return OP_MMA;
    if (draw < 55) return OP_LOAD;
    if (draw < 65) return OP_STORE;
    if (draw < 72) return OP_ZERO;
    if (draw < 85) return OP_READC;
    if (draw < 91) return OP_CSRR;
    if (draw < 97) return OP_CSRW;
    return OP_RSVD;
  endfunction

  function automatic fmt_e pick_fmt();
    int unsigned draw;
    draw = $urandom_range(99);
    if (draw < 50) return FMT_INT8;
    if (draw < 75) return FMT_INT4;
    if (draw < 88) return FMT_E4M3;
    return FMT_E5M2;
  endfunction

  // A completion names a pending op most of the time, so loads finish quickly.
  task automatic pick_completion();
    logic [N_TILES-1:0] pending;
    tile_t choice;
    pending = u_harness.load_pending_r;
    cpl_request = $urandom_range(99) < 35;
    cpl_write = u_harness.store_out_r && ($urandom_range(99) < 40);
    cpl_tile = tile_t'($urandom_range(15));
    if (cpl_write) begin
      cpl_tile = u_harness.store_tile_r;
    end else if (pending != '0 && $urandom_range(99) < 85) begin
      do begin
        choice = tile_t'($urandom_range(N_TILES - 1));
      end while (!pending[choice]);
      cpl_tile = choice;
    end
  endtask

  int unsigned count[EVENTS];
  int cycle;
  int stall;
  int flush_in;
  logic repeat_c;

  initial begin
    for (int e = 0; e < EVENTS; e++) count[e] = 0;
    stall = 0;
    flush_in = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      for (int e = 0; e < EVENTS; e++) begin
        if (event_hit[e]) count[e]++;
      end
      stall = u_harness.issued_valid ? 0 : stall + 1;
      if (stall > STALL_LIMIT) begin
        $fatal(1, "RESULT: FAIL tb_fv_seq no issue for %0d cycles at cycle %0d", STALL_LIMIT,
               cycle);
      end

      #1;
      // Mid-traffic reset, a few cycles long
      rst_n = !((cycle % RESET_EVERY) >= RESET_EVERY - 3);

      // Core: the offered op is held until taken, as the core does.
      if (!uop_valid || u_harness.accept || flush) begin
        uop_valid = $urandom_range(99) < 70;
        op = pick_op();
        repeat_c = $urandom_range(99) < 60;
        if (!repeat_c) c_tile = c_tile_t'($urandom_range(N_C_TILES - 1));
        if ($urandom_range(99) < 40) fmt = pick_fmt();
        a_signed = 1'($urandom_range(1));
        b_signed = 1'($urandom_range(1));
        a_tile = in_tile_t'($urandom_range(N_IN_TILES - 1));
        b_tile = in_tile_t'($urandom_range(N_IN_TILES - 1));
        tile = ($urandom_range(99) < 4) ? tile_t'(12 + $urandom_range(3)) :
            tile_t'($urandom_range(N_TILES - 1));
        row = row_idx_t'($urandom_range(15));
      end

      // A trap is answered by a flush one to four cycles later.
      flush = 1'b0;
      if (event_hit[9]) begin
        flush_in = 1 + $urandom_range(3);
      end
      if (flush_in > 0) begin
        flush_in--;
        flush = flush_in == 0;
      end
      if ($urandom_range(999) < 8) flush = 1'b1;

      watch = $urandom_range(99) < 5;
      ctx_free = $urandom_range(99) < 90;
      sb_free = $urandom_range(99) < 90;
      mem_busy = $urandom_range(99) < 10;
      fault_request = $urandom_range(999) < 6;
      fault_id = id_t'($urandom_range(255));
      pick_completion();
    end

    for (int e = 0; e < EVENTS; e++) begin
      $display("tb_fv_seq: event %0d seen %0d times", e, count[e]);
      if (count[e] == 0) begin
        $fatal(1, "RESULT: FAIL tb_fv_seq event %0d never seen", e);
      end
    end
    $display("RESULT: PASS tb_fv_seq");
    $finish;
  end

endmodule
