// Row walk of one reserved K or V block, with its address pipeline and close marker.
module mxu_att_walk_rows
  import mxu_att_pkg::*;
#(
    parameter int ROW_SHIFT = 6,
    parameter int STRIDE_W  = 32,
    parameter int OFFSET_W  = STRIDE_W + 8
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_flush,
    input logic [N_BANKS-1:0] i_bank_stop,

    // JOB START
    input  logic                          i_start,
    output logic                          o_free,         // a job may start this cycle
    output logic                          o_advance,
    input  logic                          i_v,
    input  logic                          i_bank,
    input  logic                          i_d128,
    input  logic                          i_empty,        // close marker only
    input  half_slot_t                    i_slot,
    input  logic           [ TOKEN_W-1:0] i_first_token,
    input  logic           [ TOKEN_W-1:0] i_last_token,
    input  mxu_pkg::addr_t                i_page_base,
    input  logic           [OFFSET_W-1:0] i_offset,
    input  logic           [STRIDE_W-1:0] i_stride,
    input  mxu_pkg::addr_t                i_base,         // K or V base

    // K AND V REQUESTS
    output att_rd_req_t o_kv_req,
    input  logic        i_kv_gnt,
    output att_close_t  o_close
);

  localparam int ADDR_W = mxu_pkg::ADDR_W;
  localparam int ROW_ADDR_W = ADDR_W - ROW_SHIFT;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [ROW_ADDR_W-1:0] row_addr_t;
  typedef logic [OFFSET_W-1:0] offset_t;
  typedef logic [STRIDE_W-1:0] stride_t;
  typedef logic [TOKEN_W-1:0] token_t;
  typedef logic [COUNT_W-1:0] count_t;

  // K or V row, or close marker, in the address pipeline
  typedef struct packed {
    logic       req;
    logic       last;
    logic       half;
    logic       bank;
    logic       v;
    half_slot_t start;
    token_t     token;
    addr_t      base;
    addr_t      partial;  // page base plus in-page offset
  } kv_sum_t;

  typedef struct packed {
    logic       req;
    logic       last;
    logic       half;
    logic       bank;
    logic       v;
    half_slot_t start;
    token_t     token;
    addr_t      addr;
  } kv_port_t;

  logic clear;
  assign clear = !i_rst_n || i_flush;

  // ROW WALK
  // One row a cycle: a block's tokens in order, both halves of a token back to back at D = 128.
  // A block without rows, or one whose command stops, ends with a close marker.
  logic       job_active_r;
  logic       job_v_r;
  logic       job_bank_r;
  logic       job_d128_r;
  logic       job_empty_r;
  half_slot_t job_start_r;
  token_t     job_token_r;
  token_t     job_last_token_r;
  logic       job_half_r;
  offset_t    job_offset_r;
  stride_t    job_stride_r;
  addr_t      job_page_r;
  addr_t      job_base_r;
  logic       job_stop;
  logic       job_end_row;
  logic       job_end;
  logic       advance;

  assign job_stop = i_bank_stop[job_bank_r];
  assign job_end_row = job_token_r == job_last_token_r && job_half_r == job_d128_r;
  assign job_end = job_active_r && (job_empty_r || job_stop || job_end_row);
  assign o_free = !job_active_r || job_end;
  assign o_advance = advance;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      job_active_r <= 1'b0;
    end else if (advance) begin
      job_active_r <= i_start || (job_active_r && !job_end);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      job_v_r          <= i_v;
      job_bank_r       <= i_bank;
      job_d128_r       <= i_d128;
      job_empty_r      <= i_empty;
      job_start_r      <= i_slot;
      job_token_r      <= i_first_token;
      job_last_token_r <= i_last_token;
      job_half_r       <= 1'b0;
      job_offset_r     <= i_offset;
      job_stride_r     <= i_stride;
      job_page_r       <= i_page_base;
      job_base_r       <= i_base;
    end else if (advance && job_active_r) begin
      if (job_d128_r && !job_half_r) begin
        job_half_r <= 1'b1;
      end else begin
        job_half_r   <= 1'b0;
        job_token_r  <= job_token_r + 1'b1;
        job_offset_r <= job_offset_r + offset_t'(job_stride_r);
      end
    end
  end

  // ADDRESS PIPELINE
  // Stage one adds the page base and the in-page offset, stage two the K or V base with the
  // second half's 64 bytes as the carry in. A row of a stopped bank turns into a bubble, or
  // into the close marker when it ends its block.
  logic      sum_valid_r;
  logic      port_valid_r;
  kv_sum_t   sum_r;
  kv_port_t  port_r;
  row_addr_t port_row;
  logic      port_done;
  logic      port_req;

  // A row offered for a bank that has just stopped is withdrawn and not counted.
  assign port_req = port_r.req && !i_bank_stop[port_r.bank];
  assign advance = !port_valid_r || !port_req || i_kv_gnt;
  assign port_done = port_valid_r && advance;
  assign port_row = sum_r.base[ADDR_W-1:ROW_SHIFT] + sum_r.partial[ADDR_W-1:ROW_SHIFT] +
      row_addr_t'(sum_r.half);

  always_ff @(posedge i_clk) begin
    if (clear) begin
      sum_valid_r  <= 1'b0;
      port_valid_r <= 1'b0;
    end else if (advance) begin
      sum_valid_r  <= job_active_r;
      port_valid_r <= sum_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      sum_r.req     <= !job_empty_r && !job_stop;
      sum_r.last    <= job_empty_r || job_stop || job_end_row;
      sum_r.half    <= job_half_r;
      sum_r.bank    <= job_bank_r;
      sum_r.v       <= job_v_r;
      sum_r.start   <= job_start_r;
      sum_r.token   <= job_token_r;
      sum_r.base    <= job_base_r;
      sum_r.partial <= job_page_r + addr_t'(job_offset_r);

      port_r.req    <= sum_r.req && !i_bank_stop[sum_r.bank];
      port_r.last   <= sum_r.last;
      port_r.half   <= sum_r.half;
      port_r.bank   <= sum_r.bank;
      port_r.v      <= sum_r.v;
      port_r.start  <= sum_r.start;
      port_r.token  <= sum_r.token;
      port_r.addr   <= {port_row, ROW_SHIFT'(0)};
    end
  end

  always_comb begin
    o_kv_req            = '0;
    o_kv_req.valid      = port_valid_r && port_req;
    o_kv_req.addr       = port_r.addr;
    o_kv_req.bank       = port_r.bank;
    o_kv_req.dest.v     = port_r.v;
    o_kv_req.dest.slot  = port_r.half ? ring_next(port_r.start, 1'b0) : port_r.start;
    o_kv_req.dest.token = port_r.token;
  end

  // CLOSES
  count_t     close_count_r;
  logic       close_valid_r;
  logic       close_v_r;
  half_slot_t close_start_r;
  count_t     close_count_out_r;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      close_count_r <= '0;
      close_valid_r <= 1'b0;
    end else begin
      close_valid_r <= port_done && port_r.last;
      if (port_done) begin
        close_count_r <= port_r.last ? '0 : close_count_r + count_t'(port_req);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (port_done && port_r.last) begin
      close_v_r         <= port_r.v;
      close_start_r     <= port_r.start;
      close_count_out_r <= close_count_r + count_t'(port_req);
    end
  end

  assign o_close = '{
          valid: close_valid_r,
          v: close_v_r,
          start: close_start_r,
          count: close_count_out_r
      };

  // ASSERTIONS
`ifndef SYNTHESIS
  a_kv_req_stable :
  assert property (@(posedge i_clk) disable iff (clear)
      o_kv_req.valid && !i_kv_gnt |=> (o_kv_req.valid && $stable(
      o_kv_req
  )) || i_bank_stop[port_r.bank]);

  a_kv_gnt_with_req :
  assert property (@(posedge i_clk) disable iff (clear) !i_kv_gnt || o_kv_req.valid);

  a_close_count :
  assert property (@(posedge i_clk) disable iff (clear)
      o_close.valid |-> int'(o_close.count) <= 2 * BLOCK_TOKENS);
`endif

endmodule
