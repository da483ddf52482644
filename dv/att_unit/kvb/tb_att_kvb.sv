// Unit testbench of the K and V block buffers against a model of rows, heads and half-slots.
module tb_att_kvb;
  import mxu_att_pkg::*;
  import mxu_att_spec_pkg::*;
  import mxu_pkg::row_data_t;

  // Buffer numbers and records are passed whole and read in part.
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int CYCLES = 200_000;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int N_BUFS = 2;  // K, V
  localparam int SLICE_BITS = SLICE_BYTES * 8;

  typedef struct {
    int       start;
    att_blk_t blk;
    int       target;       // rows the walker will request
    int       issued;
    int       arrived;
    bit       closed;
    int       reads;        // slice reads left before the release
    int       alloc_cycle;
  } blk_rec_t;

  typedef struct {
    int buf_v;
    int slot;
    int token;
  } row_rec_t;

  typedef struct {
    bit            valid;
    int            buf_v;
    att_slice_rd_t rd;
  } rd_rec_t;

  // DUT
  logic                             clk;
  logic                             rst_n;
  logic                             flush;
  att_alloc_t                       alloc;
  att_close_t                       close;
  att_rd_rsp_t                      rsp;
  logic          [N_HALF_SLOTS-1:0] k_free;
  logic          [N_HALF_SLOTS-1:0] v_free;
  att_head_t                        k_head;
  att_head_t                        v_head;
  logic                             k_release;
  logic                             v_release;
  att_slice_rd_t                    k_rd;
  att_slice_rd_t                    v_rd;
  att_slice_t                       k_rd_data;
  att_slice_t                       v_rd_data;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  mxu_att_kvb u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_flush    (flush),
      .i_alloc    (alloc),
      .i_close    (close),
      .i_kv_rsp   (rsp),
      .o_k_free   (k_free),
      .o_v_free   (v_free),
      .o_k_head   (k_head),
      .i_k_release(k_release),
      .o_v_head   (v_head),
      .i_v_release(v_release),
      .i_k_rd     (k_rd),
      .o_k_rd_data(k_rd_data),
      .i_v_rd     (v_rd),
      .o_v_rd_data(v_rd_data)
  );

  // MODEL
  blk_rec_t  blocks     [N_BUFS]                                     [           $];
  row_rec_t  issued_q   [     $];  // requested rows not yet answered
  bit        busy       [N_BUFS]                                     [HALF_SLOTS];
  int        ring       [N_BUFS];
  row_data_t rows       [N_BUFS]                                     [HALF_SLOTS] [BLOCK_TOKENS];
  bit        written    [N_BUFS]                                     [HALF_SLOTS] [BLOCK_TOKENS];
  rd_rec_t   last_rd    [N_BUFS];
  int        cycle;
  int        alloc_pct;
  int        rsp_pct;
  int        read_pct;

  int        n_blocks;
  int        n_rows;
  int        n_slices;
  int        n_releases;
  int        n_flushes;

  task automatic fail(input string reason);
    $display("RESULT: FAIL tb_att_kvb cycle %0d: %s", cycle, reason);
    $fatal(1, "tb_att_kvb: %s", reason);
  endtask

  // WATCHDOG
  initial begin
    #(longint'(WATCHDOG_CYCLES) * 10);
    fail("watchdog expired");
  end

  function automatic row_data_t random_row();
    row_data_t row;
    for (int w = 0; w < $bits(row_data_t) / 32; w++) row[32*w+:32] = $urandom;
    return row;
  endfunction

  function automatic int second_half(input int slot);
    return (slot + 1) % HALF_SLOTS;
  endfunction

  function automatic int rows_of(input att_blk_t blk);
    return $countones(blk.mask) * (blk.d128 ? 2 : 1);
  endfunction

  // CHECKS OF THE OUTPUTS OF THIS CYCLE
  task automatic check_buffer(input int b);
    logic       [N_HALF_SLOTS-1:0] free;
    att_head_t                     head;
    att_slice_t                    data;
    blk_rec_t                      r;
    bit                            ready;
    int                            slot;
    int                            k;
    free = b != 0 ? v_free : k_free;
    head = b != 0 ? v_head : k_head;
    data = b != 0 ? v_rd_data : k_rd_data;
    for (int h = 0; h < HALF_SLOTS; h++) begin
      if (free[h] !== !busy[b][h])
        fail($sformatf("buffer %0d free %b at half-slot %0d", b, free, h));
    end
    if (blocks[b].size() == 0) begin
      if (head.valid !== 1'b0) fail($sformatf("buffer %0d head valid with no block", b));
    end else begin
      r = blocks[b][0];
      ready = r.closed && r.arrived == r.issued;
      if (head.valid !== ready)
        fail($sformatf("buffer %0d head valid %b, expected %b", b, head.valid, ready));
      if (int'(head.start) != r.start)
        fail($sformatf("buffer %0d head start %0d, expected %0d", b, head.start, r.start));
      if (ready && head.blk !== r.blk)
        fail($sformatf("buffer %0d head blk %h, expected %h", b, head.blk, r.blk));
    end
    if (last_rd[b].valid) begin
      slot = int'(last_rd[b].rd.slot);
      k = int'(last_rd[b].rd.slice);
      for (int j = 0; j < BLOCK_TOKENS; j++) begin
        if (written[b][slot][j] && data[j] !== rows[b][slot][j][SLICE_BITS*k+:SLICE_BITS]) begin
          fail($sformatf(
               "buffer %0d half-slot %0d slice %0d token %0d: %h, expected %h",
               b,
               slot,
               k,
               j,
               data[j],
               rows[b][slot][j][SLICE_BITS*k+:SLICE_BITS]
               ));
        end
      end
      n_slices++;
    end
  endtask

  // DRIVE
  task automatic drive_alloc();
    int       b;
    bit       two;
    blk_rec_t r;
    int       lo;
    int       hi;
    alloc = '0;
    if ($urandom_range(99) >= alloc_pct) return;
    b   = $urandom_range(1);
    two = 1'($urandom_range(1));
    if (busy[b][ring[b]] || (two && busy[b][second_half(ring[b])])) return;
    r = '{default: 0};
    r.start = ring[b];
    r.alloc_cycle = cycle;
    r.blk.bank = 1'($urandom_range(1));
    r.blk.d128 = two;
    r.blk.first = 1'($urandom_range(1));
    r.blk.last = 1'($urandom_range(1));
    case ($urandom_range(
        7
    ))
      0: r.blk.mask = '0;  // stub
      1: r.blk.mask = 16'($urandom);
      default: begin
        lo = $urandom_range(15);
        hi = $urandom_range(lo, 15);
        for (int j = lo; j <= hi; j++) r.blk.mask[j] = 1'b1;
      end
    endcase
    r.target = rows_of(r.blk);
    if ($urandom_range(9) == 0) r.target = $urandom_range(r.target);  // stopped walker
    r.reads = $urandom_range(1, 2 * SLICES_PER_ROW);
    alloc.valid = 1'b1;
    alloc.v = 1'(b);
    alloc.start = HALF_SLOT_W'(r.start);
    alloc.blk = r.blk;
    busy[b][r.start] = 1'b1;
    if (two) busy[b][second_half(r.start)] = 1'b1;
    for (int s = 0; s < 2; s++) begin
      if (s == 0 || two) begin
        for (int j = 0; j < BLOCK_TOKENS; j++) written[b][(r.start+s)%HALF_SLOTS][j] = 1'b0;
      end
    end
    ring[b] = (ring[b] + (two ? 2 : 1)) % HALF_SLOTS;
    blocks[b].push_back(r);
    n_blocks++;
  endtask

  // The walker requests a block's rows in token order, halves back to back.
  task automatic issue_rows();
    row_rec_t row;
    int       per;
    int       j;
    for (int b = 0; b < N_BUFS; b++) begin
      foreach (blocks[b][i]) begin
        if (blocks[b][i].issued < blocks[b][i].target && blocks[b][i].alloc_cycle < cycle &&
            $urandom_range(
                3
            ) == 0) begin
          per = blocks[b][i].blk.d128 ? 2 : 1;
          j   = -1;
          for (int n = 0; n <= blocks[b][i].issued / per; n++) begin
            j++;
            while (!blocks[b][i].blk.mask[j]) j++;
          end
          row.buf_v = b;
          row.token = j;
          row.slot = (blocks[b][i].blk.d128 && blocks[b][i].issued % 2 == 1) ?
              second_half(blocks[b][i].start) : blocks[b][i].start;
          blocks[b][i].issued++;
          issued_q.push_back(row);
          break;
        end
      end
    end
  endtask

  task automatic drive_close();
    close = '0;
    for (int b = 0; b < N_BUFS; b++) begin
      foreach (blocks[b][i]) begin
        if (!blocks[b][i].closed && blocks[b][i].issued == blocks[b][i].target &&
            blocks[b][i].alloc_cycle < cycle && $urandom_range(
                2
            ) == 0) begin
          close.valid = 1'b1;
          close.v = 1'(b);
          close.start = HALF_SLOT_W'(blocks[b][i].start);
          close.count = COUNT_W'(blocks[b][i].issued);
          blocks[b][i].closed = 1'b1;
          return;
        end
      end
    end
  endtask

  // Responses come back in any order.
  task automatic drive_rsp();
    int       pick;
    row_rec_t row;
    rsp = '0;
    if (issued_q.size() == 0 || $urandom_range(99) >= rsp_pct) return;
    pick = $urandom_range(issued_q.size() - 1);
    row  = issued_q[pick];
    issued_q.delete(pick);
    rsp.valid = 1'b1;
    rsp.bank = 1'($urandom_range(1));
    rsp.fault = $urandom_range(15) == 0;
    rsp.dest.v = 1'(row.buf_v);
    rsp.dest.slot = HALF_SLOT_W'(row.slot);
    rsp.dest.token = TOKEN_W'(row.token);
    rsp.data = random_row();
    rows[row.buf_v][row.slot][row.token] = rsp.data;
    written[row.buf_v][row.slot][row.token] = 1'b1;
    foreach (blocks[row.buf_v][i]) begin
      if (blocks[row.buf_v][i].start == row.slot || (blocks[row.buf_v][i].blk.d128 && second_half(
              blocks[row.buf_v][i].start
          ) == row.slot)) begin
        blocks[row.buf_v][i].arrived++;
        break;
      end
    end
    n_rows++;
  endtask

  // The consumer reads slices of a complete head block and then releases it.
  task automatic drive_consumer(input int b);
    att_head_t     head;
    att_slice_rd_t rd;
    blk_rec_t      r;
    bit            release_now;
    head = b != 0 ? v_head : k_head;
    rd = '0;
    release_now = 1'b0;
    last_rd[b].valid = 1'b0;
    if (head.valid && $urandom_range(99) < read_pct) begin
      r = blocks[b][0];
      if (r.reads > 0) begin
        rd.valid = 1'b1;
        rd.slot =
            HALF_SLOT_W'((r.blk.d128 && $urandom_range(1) == 1) ? second_half(r.start) : r.start);
        rd.slice = SLICE_W'($urandom_range(SLICES_PER_ROW - 1));
        blocks[b][0].reads--;
        last_rd[b].valid = 1'b1;
        last_rd[b].rd = rd;
      end else begin
        release_now = 1'b1;
        busy[b][r.start] = 1'b0;
        if (r.blk.d128) busy[b][second_half(r.start)] = 1'b0;
        void'(blocks[b].pop_front());
        n_releases++;
      end
    end
    if (b == 0) begin
      k_rd = rd;
      k_release = release_now;
    end else begin
      v_rd = rd;
      v_release = release_now;
    end
  endtask

  task automatic clear_model();
    for (int b = 0; b < N_BUFS; b++) begin
      blocks[b].delete();
      ring[b] = 0;
      last_rd[b].valid = 1'b0;
      for (int h = 0; h < HALF_SLOTS; h++) busy[b][h] = 1'b0;
    end
    issued_q.delete();
    alloc = '0;
    close = '0;
    rsp = '0;
    k_rd = '0;
    v_rd = '0;
    k_release = 1'b0;
    v_release = 1'b0;
  endtask

  task automatic tick();
    @(negedge clk);
    cycle++;
    check_buffer(0);
    check_buffer(1);
    drive_alloc();
    issue_rows();
    drive_close();
    drive_rsp();
    drive_consumer(0);
    drive_consumer(1);
  endtask

  // A flush in the middle of traffic leaves every half-slot free and no head.
  task automatic flush_now();
    @(negedge clk);
    cycle++;
    clear_model();
    flush = 1'b1;
    @(negedge clk);
    cycle++;
    flush = 1'b0;
    n_flushes++;
  endtask

  initial begin
    cycle = 0;
    rst_n = 1'b0;
    flush = 1'b0;
    clear_model();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int phase = 0; phase < 8; phase++) begin
      alloc_pct = (phase % 2 == 1) ? 90 : 30;
      rsp_pct   = (phase % 4 < 2) ? 95 : 40;
      read_pct  = (phase % 3 == 0) ? 100 : 50;
      for (int i = 0; i < CYCLES / 8; i++) tick();
      if (phase == 3 || phase == 6) flush_now();
    end
    if (n_releases < 1000 || n_slices < 10000) fail("too little traffic");
    $display("tb_att_kvb: %0d blocks, %0d rows, %0d slice reads, %0d releases, %0d flushes",
             n_blocks, n_rows, n_slices, n_releases, n_flushes);
    $display("RESULT: PASS");
    $finish;
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
