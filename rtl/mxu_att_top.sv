// Attention engine top level: command, walker, memory, buffers and the compute path.
module mxu_att_top
  import mxu_pkg::mem_req_t;
  import mxu_pkg::mem_rsp_t;
  import mxu_att_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_scan_en,  // DFT scan shift, low in operation

    // COMMAND PORT
    input  logic      i_cmd_valid,
    output logic      o_cmd_ready,
    input  att_cmd_t  i_cmd,
    input  logic      i_abort,
    output logic      o_done_valid,
    output att_done_t o_done,
    output logic      o_idle,

    // REGISTER PORT
    input  logic                  i_reg_valid,
    output logic                  o_reg_ready,
    input  logic                  i_reg_write,
    input  logic [REG_ADDR_W-1:0] i_reg_addr,
    input  logic [     REG_W-1:0] i_reg_wdata,
    output logic                  o_reg_rvalid,
    output logic [     REG_W-1:0] o_reg_rdata,

    // LSU PORT
    output logic     o_mem_req_valid,
    input  logic     i_mem_req_ready,
    output mem_req_t o_mem_req,
    input  logic     i_mem_rsp_valid,
    input  mem_rsp_t i_mem_rsp,
    input  logic     i_mem_idle
);

  // UNIT WIRES
  att_ctx_t      [N_BANKS-1:0] ctx;
  logic          [N_BANKS-1:0] bank_clear;
  logic          [N_BANKS-1:0] older_busy;
  logic          [N_BANKS-1:0] bank_busy;
  logic          [N_BANKS-1:0] read_stop;
  att_fault_t    [N_BANKS-1:0] bank_fault;
  logic                        launch_valid;
  logic                        launch_bank;
  logic                        launch_ready;
  logic                        stop_all;
  logic                        flush;
  logic                        quiet;
  logic                        aborting;
  logic          [        2:0] queue_count;
  logic                        kv_issue;
  logic                        gate_en;

  att_rd_req_t                 desc_req;
  att_rd_req_t                 q_req;
  att_rd_req_t                 bt_req;
  att_rd_req_t                 kv_req;
  att_wr_req_t                 o_req;
  logic                        desc_gnt;
  logic                        q_gnt;
  logic                        bt_gnt;
  logic                        kv_gnt;
  logic                        o_gnt;
  att_rd_rsp_t                 desc_rsp;
  att_rd_rsp_t                 q_rsp;
  att_rd_rsp_t                 bt_rsp;
  att_rd_rsp_t                 kv_rsp;

  att_q_close_t                q_close;
  logic          [N_BANKS-1:0] q_free;
  att_alloc_t                  kv_alloc;
  att_close_t                  kv_close;
  logic          [N_HALF_SLOTS-1:0] k_free;
  logic          [N_HALF_SLOTS-1:0] v_free;
  att_head_t                   k_head;
  att_head_t                   v_head;
  logic                        k_release;
  logic                        v_release;
  att_slice_rd_t               k_rd;
  att_slice_rd_t               v_rd;
  att_slice_t                  k_rd_data;
  att_slice_t                  v_rd_data;

  att_score_t                  score;
  logic                        score_ready;
  logic                        pblk_valid;
  att_pblk_t                   pblk;
  logic                        pblk_release;
  att_bank_evt_t               lfin;
  att_rows_t     [N_BANKS-1:0] rows;

  att_bank_evt_t               obank_done;
  logic          [N_BANKS-1:0] obank_busy;
  att_o_rd_t                   out_rd;
  logic          [PV_LANES-1:0][FP32_W-1:0] out_rd_data;
  logic          [N_BANKS-1:0][D_MAX-1:0] elem_nan;
  logic          [N_BANKS-1:0] v_invalid;
  att_out_done_t               out_done;

  // COMMANDS
  mxu_att_cmd u_cmd (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cmd_valid   (i_cmd_valid),
      .o_cmd_ready   (o_cmd_ready),
      .i_cmd         (i_cmd),
      .i_abort       (i_abort),
      .o_done_valid  (o_done_valid),
      .o_done        (o_done),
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
      .i_fault       (bank_fault),
      .o_stop_all    (stop_all),
      .o_flush       (flush),
      .i_quiet       (quiet),
      .o_idle        (o_idle),
      .o_aborting    (aborting),
      .o_queue_count (queue_count)
  );

  // WALKER
  mxu_att_walk u_walk (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ctx         (ctx),
      .i_launch_valid(launch_valid),
      .i_launch_bank (launch_bank),
      .o_launch_ready(launch_ready),
      .i_older_busy  (older_busy),
      .i_read_stop   (read_stop),
      .i_stop_all    (stop_all),
      .i_flush       (flush),
      .o_q_req       (q_req),
      .i_q_gnt       (q_gnt),
      .o_bt_req      (bt_req),
      .i_bt_gnt      (bt_gnt),
      .o_kv_req      (kv_req),
      .i_kv_gnt      (kv_gnt),
      .i_bt_rsp      (bt_rsp),
      .o_q_close     (q_close),
      .i_q_free      (q_free),
      .o_alloc       (kv_alloc),
      .o_close       (kv_close),
      .i_k_free      (k_free),
      .i_v_free      (v_free)
  );

  // MEMORY PORT
  mxu_att_mem u_mem (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_mem_req_valid(o_mem_req_valid),
      .i_mem_req_ready(i_mem_req_ready),
      .o_mem_req      (o_mem_req),
      .i_mem_rsp_valid(i_mem_rsp_valid),
      .i_mem_rsp      (i_mem_rsp),
      .i_mem_idle     (i_mem_idle),
      .i_desc_req     (desc_req),
      .o_desc_gnt     (desc_gnt),
      .i_q_req        (q_req),
      .o_q_gnt        (q_gnt),
      .i_bt_req       (bt_req),
      .o_bt_gnt       (bt_gnt),
      .i_kv_req       (kv_req),
      .o_kv_gnt       (kv_gnt),
      .i_o_req        (o_req),
      .o_o_gnt        (o_gnt),
      .o_desc_rsp     (desc_rsp),
      .o_q_rsp        (q_rsp),
      .o_bt_rsp       (bt_rsp),
      .o_kv_rsp       (kv_rsp),
      .o_bank_busy    (bank_busy),
      .o_read_stop    (read_stop),
      .o_fault        (bank_fault),
      .i_bank_clear   (bank_clear),
      .i_stop_all     (stop_all),
      .i_flush        (flush),
      .o_quiet        (quiet),
      .o_kv_issue     (kv_issue)
  );

  // K AND V BUFFERS
  mxu_att_kvb u_kvb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (flush),
      .i_alloc    (kv_alloc),
      .i_close    (kv_close),
      .i_kv_rsp   (kv_rsp),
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

  // SCORES
  mxu_att_qk u_qk (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_scan_en    (i_scan_en),
      .i_gate_en    (gate_en),
      .i_flush      (flush),
      .i_ctx        (ctx),
      .i_q_rsp      (q_rsp),
      .i_q_close    (q_close),
      .o_q_free     (q_free),
      .i_k_head     (k_head),
      .o_k_release  (k_release),
      .o_k_rd       (k_rd),
      .i_k_rd_data  (k_rd_data),
      .o_score      (score),
      .i_score_ready(score_ready)
  );

  // SOFTMAX WEIGHTS
  mxu_att_smx u_smx (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (flush),
      .i_ctx         (ctx),
      .i_score       (score),
      .o_score_ready (score_ready),
      .o_pblk_valid  (pblk_valid),
      .o_pblk        (pblk),
      .i_pblk_release(pblk_release),
      .o_lfin        (lfin),
      .o_rows        (rows)
  );

  // WEIGHTED SUM OF V
  mxu_att_pv u_pv (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_scan_en     (i_scan_en),
      .i_gate_en     (gate_en),
      .i_flush       (flush),
      .i_ctx         (ctx),
      .i_pblk_valid  (pblk_valid),
      .i_pblk        (pblk),
      .o_pblk_release(pblk_release),
      .i_v_head      (v_head),
      .o_v_release   (v_release),
      .o_v_rd        (v_rd),
      .i_v_rd_data   (v_rd_data),
      .i_obank_busy  (obank_busy),
      .o_obank_done  (obank_done),
      .i_out_rd      (out_rd),
      .o_out_rd_data (out_rd_data),
      .o_elem_nan    (elem_nan),
      .o_v_invalid   (v_invalid)
  );

  // OUTPUT
  mxu_att_out u_out (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (flush),
      .i_ctx        (ctx),
      .i_lfin       (lfin),
      .i_rows       (rows),
      .i_obank_done (obank_done),
      .o_obank_busy (obank_busy),
      .o_out_rd     (out_rd),
      .i_out_rd_data(out_rd_data),
      .i_elem_nan   (elem_nan),
      .i_v_invalid  (v_invalid),
      .i_read_stop  (read_stop),
      .i_stop_all   (stop_all),
      .o_o_req      (o_req),
      .i_o_gnt      (o_gnt),
      .o_out_done   (out_done)
  );

  // REGISTERS
  mxu_att_csr u_csr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_reg_valid  (i_reg_valid),
      .o_reg_ready  (o_reg_ready),
      .i_reg_write  (i_reg_write),
      .i_reg_addr   (i_reg_addr),
      .i_reg_wdata  (i_reg_wdata),
      .o_reg_rvalid (o_reg_rvalid),
      .o_reg_rdata  (o_reg_rdata),
      .i_done_valid (o_done_valid),
      .i_done       (o_done),
      .i_kv_issue   (kv_issue),
      .i_idle       (o_idle),
      .i_aborting   (aborting),
      .i_queue_count(queue_count),
      .o_gate_en    (gate_en)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_cmd_ready && !o_mem_req_valid && !o_done_valid);

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_req_valid && !i_mem_req_ready |=> o_mem_req_valid && $stable(o_mem_req));
`endif

endmodule
