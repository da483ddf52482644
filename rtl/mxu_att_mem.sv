// LSU port: arbitration, tags, response routing, fault records and the drop after reset.
module mxu_att_mem
  import mxu_pkg::mem_req_t;
  import mxu_pkg::mem_rsp_t;
  import mxu_att_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // LSU PORT
    output logic     o_mem_req_valid,
    input  logic     i_mem_req_ready,
    output mem_req_t o_mem_req,
    input  logic     i_mem_rsp_valid,
    input  mem_rsp_t i_mem_rsp,
    input  logic     i_mem_idle,

    // REQUEST STREAMS
    input  att_rd_req_t i_desc_req,
    output logic        o_desc_gnt,
    input  att_rd_req_t i_q_req,
    output logic        o_q_gnt,
    input  att_rd_req_t i_bt_req,
    output logic        o_bt_gnt,
    input  att_rd_req_t i_kv_req,
    output logic        o_kv_gnt,
    input  att_wr_req_t i_o_req,
    output logic        o_o_gnt,

    // RESPONSES
    output att_rd_rsp_t o_desc_rsp,
    output att_rd_rsp_t o_q_rsp,
    output att_rd_rsp_t o_bt_rsp,
    output att_rd_rsp_t o_kv_rsp,

    // BANKS
    output logic       [N_BANKS-1:0] o_bank_busy,
    output logic       [N_BANKS-1:0] o_read_stop,
    output att_fault_t [N_BANKS-1:0] o_fault,
    input  logic       [N_BANKS-1:0] i_bank_clear,
    input  logic                     i_stop_all,
    input  logic                     i_flush,
    output logic                     o_quiet,
    output logic                     o_kv_issue
);

  import mxu_pkg::N_TAGS;
  import mxu_pkg::tag_t;
  import mxu_pkg::addr_t;

  // SOURCES, highest priority first
  localparam int N_SRC = 5;
  localparam int SRC_O = 0;
  localparam int SRC_DESC = 1;
  localparam int SRC_Q = 2;
  localparam int SRC_BT = 3;
  localparam int SRC_KV = 4;
  localparam int N_RSP = 4;  // response outputs
  localparam int RSP_DESC = 0;
  localparam int RSP_Q = 1;
  localparam int RSP_BT = 2;
  localparam int RSP_KV = 3;

  typedef struct packed {
    stream_e   stream;
    logic      bank;
    att_dest_t dest;
    addr_t     addr;
  } tag_entry_t;

  typedef struct packed {
    logic     kv;   // counted by o_kv_issue when taken
    mem_req_t req;
  } out_entry_t;

  logic                      idle_seen_r;

  // arbitration
  logic        [  N_SRC-1:0] src_valid;
  logic        [  N_SRC-1:0] src_sel;
  logic                      can_grant;
  logic                      grant;
  logic                      tag_avail;
  tag_t                      alloc_tag;
  addr_t                     rd_addr;
  logic                      rd_bank;
  att_dest_t                 rd_dest;
  out_entry_t                new_entry;
  tag_entry_t                new_tag_entry;

  // output register and skid
  logic                      out_valid_r;
  logic                      skid_valid_r;
  out_entry_t                out_r;
  out_entry_t                skid_r;
  logic                      take;
  logic                      load_out;
  logic                      load_skid;

  // tags
  logic        [ N_TAGS-1:0] busy_r;
  logic        [ N_TAGS-1:0] busy_nxt;
  tag_entry_t                table_r       [ N_TAGS];
  logic        [ N_TAGS-1:0] tag_bank;
  logic        [ N_TAGS-1:0] older_r       [ N_TAGS];  // older_r[t][u]: u was sent before t
  logic        [ N_TAGS-1:0] older_nxt     [ N_TAGS];

  // responses
  logic                      rsp_valid_r;
  mem_rsp_t                  rsp_r;
  tag_entry_t                rsp_entry;
  logic                      rsp_take;
  logic                      rsp_read;
  att_rd_rsp_t               rsp_out;
  att_rd_rsp_t               rsp_out_r;
  logic        [  N_RSP-1:0] rsp_stream_r;

  // fault records
  att_fault_t  [N_BANKS-1:0] rec_r;
  att_fault_t  [N_BANKS-1:0] rec_nxt;
  logic        [ N_TAGS-1:0] rec_older_r   [N_BANKS];  // outstanding and older than the record
  logic        [ N_TAGS-1:0] rec_older_nxt [N_BANKS];
  logic        [N_BANKS-1:0] read_stop_r;
  logic        [N_BANKS-1:0] read_stop_nxt;

  // LSU IDLE GATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_seen_r <= 1'b0;
    end else if (i_mem_idle) begin
      idle_seen_r <= 1'b1;
    end
  end

  // ARBITRATION
  // A Q, BT, K or V read of a bank whose read stop is set is never granted, and its
  // requester drops it. The descriptor read of the next command can come before the
  // bank clear takes effect, so it is not held back.
  assign src_valid[SRC_O]    = i_o_req.valid;
  assign src_valid[SRC_DESC] = i_desc_req.valid;
  assign src_valid[SRC_Q]    = i_q_req.valid && !read_stop_r[i_q_req.bank];
  assign src_valid[SRC_BT]   = i_bt_req.valid && !read_stop_r[i_bt_req.bank];
  assign src_valid[SRC_KV]   = i_kv_req.valid && !read_stop_r[i_kv_req.bank];

  always_comb begin
    src_sel = '0;
    for (int s = N_SRC - 1; s >= 0; s--) begin
      if (src_valid[s]) begin
        src_sel = '0;
        src_sel[s] = 1'b1;
      end
    end
  end

  // The skid register takes a grant while the output register waits, so the grant
  // depends on registered state only and never on i_mem_req_ready.
  assign can_grant = i_rst_n && idle_seen_r && !i_stop_all && !skid_valid_r && tag_avail;
  assign grant = can_grant && |src_valid;

  assign o_o_gnt = can_grant && src_sel[SRC_O];
  assign o_desc_gnt = can_grant && src_sel[SRC_DESC];
  assign o_q_gnt = can_grant && src_sel[SRC_Q];
  assign o_bt_gnt = can_grant && src_sel[SRC_BT];
  assign o_kv_gnt = can_grant && src_sel[SRC_KV];

  // LOWEST FREE TAG
  always_comb begin
    alloc_tag = '0;
    for (int t = N_TAGS - 1; t >= 0; t--) begin
      if (!busy_r[t]) begin
        alloc_tag = tag_t'(t);
      end
    end
  end

  assign tag_avail = !(&busy_r);

  // NEW REQUEST
  always_comb begin
    rd_addr = i_kv_req.addr;
    rd_bank = i_kv_req.bank;
    rd_dest = i_kv_req.dest;
    if (src_sel[SRC_DESC]) begin
      rd_addr = i_desc_req.addr;
      rd_bank = i_desc_req.bank;
      rd_dest = i_desc_req.dest;
    end else if (src_sel[SRC_Q]) begin
      rd_addr = i_q_req.addr;
      rd_bank = i_q_req.bank;
      rd_dest = i_q_req.dest;
    end else if (src_sel[SRC_BT]) begin
      rd_addr = i_bt_req.addr;
      rd_bank = i_bt_req.bank;
      rd_dest = i_bt_req.dest;
    end
  end

  always_comb begin
    new_entry = '0;
    new_entry.req.tag = alloc_tag;
    new_entry.kv = src_sel[SRC_KV];
    new_tag_entry = '0;
    if (src_sel[SRC_O]) begin
      new_entry.req.write  = 1'b1;
      new_entry.req.addr   = i_o_req.addr;
      new_entry.req.data   = i_o_req.data;
      new_tag_entry.stream = STREAM_O;
      new_tag_entry.bank   = i_o_req.bank;
      new_tag_entry.addr   = i_o_req.addr;
    end else begin
      new_entry.req.addr = rd_addr;
      new_tag_entry.bank = rd_bank;
      new_tag_entry.dest = rd_dest;
      new_tag_entry.addr = rd_addr;
      if (src_sel[SRC_DESC]) begin
        new_tag_entry.stream = STREAM_DESC;
      end else if (src_sel[SRC_Q]) begin
        new_tag_entry.stream = STREAM_Q;
      end else if (src_sel[SRC_BT]) begin
        new_tag_entry.stream = STREAM_BT;
      end else if (rd_dest.v) begin
        new_tag_entry.stream = STREAM_V;
      end else begin
        new_tag_entry.stream = STREAM_K;
      end
    end
  end

  // OUTPUT REGISTER AND SKID
  assign take = o_mem_req_valid && i_mem_req_ready;
  assign load_out = take ? (skid_valid_r || grant) : (!out_valid_r && grant);
  assign load_skid = !take && out_valid_r && grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      if (load_out) begin
        out_valid_r <= 1'b1;
      end else if (take) begin
        out_valid_r <= 1'b0;
      end
      if (load_skid) begin
        skid_valid_r <= 1'b1;
      end else if (take) begin
        skid_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_out) begin
      out_r <= skid_valid_r ? skid_r : new_entry;
    end
    if (load_skid) begin
      skid_r <= new_entry;
    end
  end

  // Valid is gated by the reset input as well, because the register clears only at
  // the end of the first reset cycle.
  assign o_mem_req_valid = out_valid_r && i_rst_n;
  assign o_mem_req = out_r.req;
  assign o_kv_issue = take && out_r.kv;

  // RESPONSE REGISTER
  // Until the LSU has been idle once after reset, a response can only answer a request
  // sent before the reset, so it is dropped.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= i_mem_rsp_valid && idle_seen_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_mem_rsp_valid) begin
      rsp_r <= i_mem_rsp;
    end
  end

  // RESPONSE ROUTING
  assign rsp_entry = table_r[rsp_r.tag];
  assign rsp_take  = rsp_valid_r && busy_r[rsp_r.tag];
  assign rsp_read  = rsp_entry.stream != STREAM_O;

  always_comb begin
    rsp_out = '0;
    rsp_out.bank = rsp_entry.bank;
    rsp_out.dest = rsp_entry.dest;
    rsp_out.data = rsp_r.data;
    rsp_out.fault = rsp_r.fault;
  end

  // RESPONSE OUTPUTS
  // The routed response is registered once more, because the tag table read and the slot
  // bookkeeping of kvb and the walker do not fit in one cycle together. A response held here
  // still counts as outstanding for its bank.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rsp_stream_r <= '0;
    end else begin
      rsp_stream_r[RSP_DESC] <= rsp_take && rsp_entry.stream == STREAM_DESC;
      rsp_stream_r[RSP_Q] <= rsp_take && rsp_entry.stream == STREAM_Q;
      rsp_stream_r[RSP_BT] <= rsp_take && rsp_entry.stream == STREAM_BT;
      rsp_stream_r[RSP_KV]   <= rsp_take &&
          (rsp_entry.stream == STREAM_K || rsp_entry.stream == STREAM_V);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rsp_take) begin
      rsp_out_r <= rsp_out;
    end
  end

  always_comb begin
    o_desc_rsp       = rsp_out_r;
    o_q_rsp          = rsp_out_r;
    o_bt_rsp         = rsp_out_r;
    o_kv_rsp         = rsp_out_r;
    o_desc_rsp.valid = rsp_stream_r[RSP_DESC];
    o_q_rsp.valid    = rsp_stream_r[RSP_Q];
    o_bt_rsp.valid   = rsp_stream_r[RSP_BT];
    o_kv_rsp.valid   = rsp_stream_r[RSP_KV];
  end

  // TAG TABLE
  always_comb begin
    busy_nxt = busy_r;
    if (rsp_take) begin
      busy_nxt[rsp_r.tag] = 1'b0;
    end
    if (grant) begin
      busy_nxt[alloc_tag] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      busy_r <= '0;
    end else begin
      busy_r <= busy_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (grant) begin
      table_r[alloc_tag] <= new_tag_entry;
    end
  end

  always_comb begin
    for (int t = 0; t < N_TAGS; t++) begin
      tag_bank[t] = table_r[t].bank;
    end
  end

  always_comb begin
    for (int b = 0; b < N_BANKS; b++) begin
      o_bank_busy[b] = |(busy_r & (b == 0 ? ~tag_bank : tag_bank)) ||
          (|rsp_stream_r && rsp_out_r.bank == 1'(b));
    end
  end

  assign o_quiet = !(|busy_r) && !(|rsp_stream_r);

  // AGE MATRIX
  // A new tag is younger than every busy tag. Bits of free tags are stale and always
  // masked with the busy map.
  always_comb begin
    for (int t = 0; t < N_TAGS; t++) begin
      older_nxt[t] = older_r[t];
      if (grant) begin
        older_nxt[t][alloc_tag] = 1'b0;
      end
    end
    if (grant) begin
      older_nxt[alloc_tag] = busy_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < N_TAGS; t++) begin
        older_r[t] <= '0;
      end
    end else begin
      older_r <= older_nxt;
    end
  end

  // FAULT RECORDS
  // The recorded request may have answered already, so each bank keeps the outstanding
  // tags that are older than its record. A faulted response replaces the record only
  // when its tag is among them.
  always_comb begin
    for (int b = 0; b < N_BANKS; b++) begin
      rec_nxt[b] = rec_r[b];
      rec_older_nxt[b] = rec_older_r[b];
      read_stop_nxt[b] = read_stop_r[b];

      if (rsp_take && rsp_r.fault && rsp_entry.bank == 1'(b)) begin
        if (!rec_r[b].valid || rec_older_r[b][rsp_r.tag]) begin
          rec_nxt[b].valid  = 1'b1;
          rec_nxt[b].stream = rsp_entry.stream;
          rec_nxt[b].addr   = rsp_entry.addr;
          rec_nxt[b].cause  = rsp_r.cause;
          rec_older_nxt[b]  = older_r[rsp_r.tag] & busy_r & (b == 0 ? ~tag_bank : tag_bank);
        end
        if (rsp_read) begin
          read_stop_nxt[b] = 1'b1;
        end
      end

      if (rsp_take) begin
        rec_older_nxt[b][rsp_r.tag] = 1'b0;
      end

      if (i_bank_clear[b]) begin
        rec_nxt[b] = '0;
        rec_older_nxt[b] = '0;
        read_stop_nxt[b] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rec_r <= '0;
      read_stop_r <= '0;
      for (int b = 0; b < N_BANKS; b++) begin
        rec_older_r[b] <= '0;
      end
    end else begin
      rec_r <= rec_nxt;
      read_stop_r <= read_stop_nxt;
      rec_older_r <= rec_older_nxt;
    end
  end

  assign o_read_stop = read_stop_r;
  assign o_fault = rec_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_req_valid && !i_mem_req_ready |=> o_mem_req_valid && $stable(
      o_mem_req
  ));

  a_no_req_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_mem_req_valid);

  a_no_req_before_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !idle_seen_r |-> !o_mem_req_valid);

  a_sent_tag_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_req_valid |-> busy_r[o_mem_req.tag]);

  a_grant_free_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant |-> !busy_r[alloc_tag]);

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_o_gnt, o_desc_gnt, o_q_gnt, o_bt_gnt, o_kv_gnt}
  ));

  a_grant_has_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!o_o_gnt || i_o_req.valid) && (!o_desc_gnt || i_desc_req.valid) &&
      (!o_q_gnt || i_q_req.valid) && (!o_bt_gnt || i_bt_req.valid) &&
      (!o_kv_gnt || i_kv_req.valid));

  a_no_grant_on_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stop_all |-> !grant);

  a_no_read_of_stopped_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant && !src_sel[SRC_O] && !src_sel[SRC_DESC] |-> !read_stop_r[rd_bank]);

  a_skid_behind_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> out_valid_r);

  a_rsp_busy_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_valid_r |-> busy_r[rsp_r.tag]);

  a_rsp_not_sent_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_valid_r |-> !(out_valid_r && out_r.req.tag == rsp_r.tag) &&
      !(skid_valid_r && skid_r.req.tag == rsp_r.tag));

  a_kv_issue_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_kv_issue |-> take);

  a_flush_when_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> o_quiet);

  for (genvar b = 0; b < N_BANKS; b++) begin : g_bank_checks
    a_clear_idle_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bank_clear[b] |-> !o_bank_busy[b]);

    a_stop_has_record :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_read_stop[b] |-> o_fault[b].valid);
  end
`endif

endmodule
