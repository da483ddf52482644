// One block buffer of K or V rows in skewed 32-bit RAM banks, with its half-slot bookkeeping.
module mxu_att_kvb_buf
  import mxu_att_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // WALKER AND RESPONSES
    // The buffer is picked outside, so the v bit of a reservation or a close is not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  att_alloc_t                            i_alloc,     // valid only for this buffer
    input  att_close_t                            i_close,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                  i_wr_valid,
    input  logic               [ HALF_SLOT_W-1:0] i_wr_slot,
    input  logic               [     TOKEN_W-1:0] i_wr_token,
    input  mxu_pkg::row_data_t                    i_wr_data,
    output logic               [N_HALF_SLOTS-1:0] o_free,

    // CONSUMER
    output att_head_t     o_head,
    input  logic          i_release,
    input  att_slice_rd_t i_rd,
    output att_slice_t    o_rd_data
);

  localparam int BANKS = SLICES_PER_ROW;
  localparam int SLICE_BITS = SLICE_BYTES * 8;
  localparam int BANK_SEL_W = $clog2(BANKS);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [KV_ADDR_W-1:0] word_addr_t;
  typedef logic [BANK_SEL_W-1:0] bank_sel_t;
  typedef logic [BANKS-1:0][SLICE_BITS-1:0] bank_row_t;

  logic clear;
  assign clear = !i_rst_n || i_flush;

  // HALF-SLOT STATE
  // A block's state is kept at its start half-slot; owner maps either half to that start.
  logic       [N_HALF_SLOTS-1:0] busy_r;
  half_slot_t [N_HALF_SLOTS-1:0] owner_r;
  logic       [N_HALF_SLOTS-1:0] closed_r;
  count_t     [N_HALF_SLOTS-1:0] expected_r;
  count_t     [N_HALF_SLOTS-1:0] arrived_r;
  att_blk_t   [N_HALF_SLOTS-1:0] blk_r;
  half_slot_t                    head_r;
  half_slot_t                    alloc_next;
  half_slot_t                    head_next;
  half_slot_t                    wr_owner;
  logic       [N_HALF_SLOTS-1:0] head_done;

  assign alloc_next = ring_next(i_alloc.start, 1'b0);
  assign head_next  = ring_next(head_r, 1'b0);
  assign wr_owner   = owner_r[i_wr_slot];

  for (genvar h = 0; h < N_HALF_SLOTS; h++) begin : g_done
    assign head_done[h] = closed_r[h] && arrived_r[h] == expected_r[h];
  end

  always_ff @(posedge i_clk) begin
    if (clear) begin
      busy_r   <= '0;
      closed_r <= '0;
      head_r   <= '0;
    end else begin
      if (i_release) begin
        busy_r[head_r]   <= 1'b0;
        closed_r[head_r] <= 1'b0;
        if (blk_r[head_r].d128) begin
          busy_r[head_next] <= 1'b0;
        end
        head_r <= ring_next(head_r, blk_r[head_r].d128);
      end
      if (i_alloc.valid) begin
        busy_r[i_alloc.start]   <= 1'b1;
        closed_r[i_alloc.start] <= 1'b0;
        if (i_alloc.blk.d128) begin
          busy_r[alloc_next] <= 1'b1;
        end
      end
      if (i_close.valid) begin
        closed_r[i_close.start] <= 1'b1;
      end
    end
  end

  // Counts are written on reservation, so they need no reset.
  always_ff @(posedge i_clk) begin
    if (i_alloc.valid) begin
      owner_r[i_alloc.start] <= i_alloc.start;
      if (i_alloc.blk.d128) begin
        owner_r[alloc_next] <= i_alloc.start;
      end
      blk_r[i_alloc.start] <= i_alloc.blk;
      arrived_r[i_alloc.start] <= '0;
    end
    if (i_wr_valid) begin
      arrived_r[wr_owner] <= arrived_r[wr_owner] + 1'b1;
    end
    if (i_close.valid) begin
      expected_r[i_close.start] <= i_close.count;
    end
  end

  assign o_free = ~busy_r;

  always_comb begin
    o_head       = '0;
    o_head.valid = busy_r[head_r] && head_done[head_r];
    o_head.start = head_r;
    o_head.blk   = blk_r[head_r];
  end

  // WRITE PATH
  // Slice k of token j goes to bank (j + k) mod 16, so the row is rotated up by j chunks and
  // bank b writes word 16 h + (b - j) mod 16.
  bank_row_t wr_row;
  bank_row_t wr_rotated;
  word_addr_t [BANKS-1:0] wr_addr;

  assign wr_row = i_wr_data[BANKS*SLICE_BITS-1:0];

  mxu_trf_rot #(
      .CHUNKS     (BANKS),
      .WIDTH      (SLICE_BITS),
      .TOWARD_HIGH(1'b1)
  ) u_wr_rot (
      .i_data  (wr_row),
      .i_amount(bank_sel_t'(i_wr_token)),
      .o_data  (wr_rotated)
  );

  for (genvar b = 0; b < BANKS; b++) begin : g_wr_addr
    assign wr_addr[b] = {i_wr_slot, bank_sel_t'(bank_sel_t'(b) - bank_sel_t'(i_wr_token))};
  end

  // BANKS
  // A slice read takes word 16 h + k of every bank.
  word_addr_t rd_addr;
  bank_row_t  rd_bank_data;
  bank_sel_t  rd_slice_r;

  assign rd_addr = {i_rd.slot, i_rd.slice};

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    mxu_ram_1r1w #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(SLICE_BITS)
    ) u_bank (
        .i_clk    (i_clk),
        .i_rd_en  (i_rd.valid),
        .i_rd_addr(rd_addr),
        .o_rd_data(rd_bank_data[b]),
        .i_wr_en  (i_wr_valid),
        .i_wr_addr(wr_addr[b]),
        .i_wr_data(wr_rotated[b])
    );
  end

  always_ff @(posedge i_clk) begin
    if (i_rd.valid) begin
      rd_slice_r <= i_rd.slice;
    end
  end

  // READ ALIGNMENT
  // Token j of the slice sits in bank (j + k) mod 16, so the bank outputs rotate down by k.
  mxu_trf_rot #(
      .CHUNKS     (BANKS),
      .WIDTH      (SLICE_BITS),
      .TOWARD_HIGH(1'b0)
  ) u_rd_rot (
      .i_data  (rd_bank_data),
      .i_amount(rd_slice_r),
      .o_data  (o_rd_data)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  half_slot_t alloc_ptr_r;  // where the next reservation must start

  always_ff @(posedge i_clk) begin
    if (clear) begin
      alloc_ptr_r <= '0;
    end else if (i_alloc.valid) begin
      alloc_ptr_r <= ring_next(i_alloc.start, i_alloc.blk.d128);
    end
  end

  a_alloc_ring_order :
  assert property (@(posedge i_clk) disable iff (clear)
      i_alloc.valid |-> i_alloc.start == alloc_ptr_r && int'(i_alloc.start) < N_HALF_SLOTS);

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (clear)
      i_alloc.valid |-> !busy_r[i_alloc.start] && (!i_alloc.blk.d128 || !busy_r[alloc_next]));

  a_close_open :
  assert property (@(posedge i_clk) disable iff (clear)
      i_close.valid |-> busy_r[i_close.start] && owner_r[i_close.start] == i_close.start &&
      !closed_r[i_close.start] &&
      int'(i_close.count) <= $countones(
      blk_r[i_close.start].mask
  ) * (blk_r[i_close.start].d128 ? 2 : 1));

  a_wr_busy :
  assert property (@(posedge i_clk) disable iff (clear)
      i_wr_valid |-> int'(i_wr_slot) < N_HALF_SLOTS && busy_r[i_wr_slot] &&
      blk_r[wr_owner].mask[i_wr_token] &&
      (wr_owner == i_wr_slot || blk_r[wr_owner].d128));

  a_wr_not_past_count :
  assert property (@(posedge i_clk) disable iff (clear)
      i_wr_valid && closed_r[wr_owner] |-> arrived_r[wr_owner] < expected_r[wr_owner]);

  a_wr_count_bound :
  assert property (@(posedge i_clk) disable iff (clear)
      i_wr_valid |-> int'(arrived_r[wr_owner]) < 2 * BLOCK_TOKENS);

  a_release_ready :
  assert property (@(posedge i_clk) disable iff (clear) i_release |-> o_head.valid);

  a_rd_ready :
  assert property (@(posedge i_clk) disable iff (clear)
      i_rd.valid |-> int'(i_rd.slot) < N_HALF_SLOTS && busy_r[i_rd.slot] &&
      head_done[owner_r[i_rd.slot]]);
`endif

endmodule
