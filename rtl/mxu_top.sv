// Matrix unit top level: sequencer, tile file, load-store path, array and result stage.
module mxu_top
  import mxu_pkg::*;
// The size parameters take their defaults from package constants of the same name.
/* verilator lint_off VARHIDDEN */
#(
    parameter int ROWS  = mxu_pkg::ROWS,
    parameter int COLS  = mxu_pkg::COLS,
    parameter int LANES = mxu_pkg::LANES
) (
    /* verilator lint_on VARHIDDEN */
    input logic i_clk,
    input logic i_rst_n,
    input logic i_scan_en,  // DFT scan shift, low in operation

    // CORE ISSUE PORT
    input  logic i_uop_valid,
    output logic o_uop_ready,
    input  uop_t i_uop,
    input  logic i_flush,

    // CORE REPORTS
    output logic      o_issued_valid,
    output id_t       o_issued_id,
    output logic      o_done_valid,
    output mem_done_t o_done,
    output logic      o_trap_valid,
    output id_t       o_trap_id,
    output logic      o_result_valid,
    output result_t   o_result,
    output logic      o_idle,

    // LSU PORT
    output logic     o_mem_req_valid,
    input  logic     i_mem_req_ready,
    output mem_req_t o_mem_req,
    input  logic     i_mem_rsp_valid,
    input  mem_rsp_t i_mem_rsp,
    input  logic     i_mem_idle
);

  localparam int SLICE_BITS = LANES * 8;

  // UNIT WIRES
  arr_ctl_t seq_arr_ctl;
  arr_ctl_t trf_arr_ctl;
  drain_t seq_drain;
  drain_t seq_drain_next;
  czero_t seq_czero;
  crow_rd_t seq_crow_rd;
  crow_rd_data_t res_crow_rd_data;
  crow_wr_t ldst_crow_wr;
  trf_wr_t ldst_trf_wr;
  mem_cmd_t seq_mem_cmd;
  mem_cpl_t ldst_mem_cpl;
  fault_rec_t ldst_fault_rec;
  csr_cmd_t seq_csr_cmd;
  csr_data_t csr_rdata;
  status_t seq_status;
  fflags_t res_fflags_set;
  logic ldst_ctx_free;
  logic ldst_sb_free;
  logic ldst_fault_seen;
  logic ldst_mem_busy;
  logic seq_result_csr;
  logic seq_result_valid;
  id_t seq_result_id;
  logic csr_gate_en;

  logic [ROWS-1:0][SLICE_BITS-1:0] trf_a_slice;
  logic [ROWS-1:0][SLICE_BITS-1:0] trf_b_slice;
  mxu_dp_pkg::a_opnd_t [ROWS-1:0] unpk_a_opnd;
  mxu_dp_pkg::b_opnd_t [COLS-1:0] unpk_b_opnd;
  mxu_dp_pkg::pe_ctl_t unpk_pe_ctl;
  arr_ctl_t arr_arr_ctl;
  pe_out_t [ROWS/2-1:0][COLS-1:0] arr_drain_bus;

  // SEQUENCER
  mxu_seq #(
      .ROWS(ROWS)
  ) u_seq (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_uop_valid   (i_uop_valid),
      .o_uop_ready   (o_uop_ready),
      .i_uop         (i_uop),
      .i_flush       (i_flush),
      .o_issued_valid(o_issued_valid),
      .o_issued_id   (o_issued_id),
      .o_trap_valid  (o_trap_valid),
      .o_trap_id     (o_trap_id),
      .o_result_valid(seq_result_valid),
      .o_result_id   (seq_result_id),
      .o_result_csr  (seq_result_csr),
      .o_idle        (o_idle),
      .o_arr_ctl     (seq_arr_ctl),
      .o_drain       (seq_drain),
      .o_drain_next  (seq_drain_next),
      .o_czero       (seq_czero),
      .o_crow_rd     (seq_crow_rd),
      .o_mem_cmd     (seq_mem_cmd),
      .i_ctx_free    (ldst_ctx_free),
      .i_sb_free     (ldst_sb_free),
      .i_mem_cpl     (ldst_mem_cpl),
      .i_fault_seen  (ldst_fault_seen),
      .i_mem_busy    (ldst_mem_busy),
      .i_fault_rec   (ldst_fault_rec),
      .o_csr_cmd     (seq_csr_cmd),
      .o_status      (seq_status)
  );

  // TILE REGISTER FILE
  mxu_trf #(
      .ROWS (ROWS),
      .LANES(LANES)
  ) u_trf (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_arr_ctl(seq_arr_ctl),
      .i_wr     (ldst_trf_wr),
      .o_arr_ctl(trf_arr_ctl),
      .o_a_slice(trf_a_slice),
      .o_b_slice(trf_b_slice)
  );

  // UNPACK AND BROADCAST
  mxu_unpk #(
      .ROWS (ROWS),
      .COLS (COLS),
      .LANES(LANES)
  ) u_unpk (
      .i_arr_ctl(trf_arr_ctl),
      .i_a_slice(trf_a_slice),
      .i_b_slice(trf_b_slice),
      .o_pe_ctl (unpk_pe_ctl),
      .o_a_opnd (unpk_a_opnd),
      .o_b_opnd (unpk_b_opnd)
  );

  // DOT-PRODUCT ARRAY
  mxu_arr #(
      .ROWS (ROWS),
      .COLS (COLS),
      .LANES(LANES)
  ) u_arr (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_gate_en  (csr_gate_en),
      .i_scan_en  (i_scan_en),
      .i_drain    (seq_drain),
      .i_arr_ctl  (trf_arr_ctl),
      .i_pe_ctl   (unpk_pe_ctl),
      .i_a_opnd   (unpk_a_opnd),
      .i_b_opnd   (unpk_b_opnd),
      .o_arr_ctl  (arr_arr_ctl),
      .o_drain_bus(arr_drain_bus)
  );

  // RESULT STAGE AND ACCUMULATOR TILES
  mxu_res #(
      .ROWS(ROWS),
      .COLS(COLS)
  ) u_res (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_arr_ctl     (arr_arr_ctl),
      .i_drain_next  (seq_drain_next),
      .i_drain_bus   (arr_drain_bus),
      .i_czero       (seq_czero),
      .i_crow_rd     (seq_crow_rd),
      .o_crow_rd_data(res_crow_rd_data),
      .i_crow_wr     (ldst_crow_wr),
      .o_fflags_set  (res_fflags_set)
  );

  // LOAD-STORE PATH
  mxu_ldst #(
      .ROWS (ROWS),
      .LANES(LANES)
  ) u_ldst (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_mem_cmd      (seq_mem_cmd),
      .i_trap         (o_trap_valid),
      .o_ctx_free     (ldst_ctx_free),
      .o_sb_free      (ldst_sb_free),
      .i_store_ctl    (trf_arr_ctl),
      .i_store_col    (trf_a_slice),
      .i_crow_rd_data (res_crow_rd_data),
      .o_trf_wr       (ldst_trf_wr),
      .o_crow_wr      (ldst_crow_wr),
      .o_mem_req_valid(o_mem_req_valid),
      .i_mem_req_ready(i_mem_req_ready),
      .o_mem_req      (o_mem_req),
      .i_mem_rsp_valid(i_mem_rsp_valid),
      .i_mem_rsp      (i_mem_rsp),
      .i_mem_idle     (i_mem_idle),
      .o_mem_cpl      (ldst_mem_cpl),
      .o_fault_seen   (ldst_fault_seen),
      .o_mem_busy     (ldst_mem_busy),
      .o_fault_rec    (ldst_fault_rec)
  );

  // CONTROL AND STATUS REGISTERS
  mxu_csr #(
      .ROWS (ROWS),
      .COLS (COLS),
      .LANES(LANES)
  ) u_csr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_csr_cmd   (seq_csr_cmd),
      .o_rdata     (csr_rdata),
      .i_fflags_set(res_fflags_set),
      .i_trap      (o_trap_valid),
      .i_fault_rec (ldst_fault_rec),
      .i_status    (seq_status),
      .o_gate_en   (csr_gate_en)
  );

  // CORE REPORTS
  assign o_done_valid = ldst_mem_cpl.valid;
  assign o_done = ldst_mem_cpl.report;

  assign o_result_valid = seq_result_valid;
  assign o_result.id = seq_result_id;
  assign o_result.data = seq_result_csr ? row_data_t'(csr_rdata) : res_crow_rd_data.data;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_result_has_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid && !seq_result_csr |-> res_crow_rd_data.valid && !res_crow_rd_data.store);

  // An idle block leaves the array with no step, so every accumulator holds.
  a_idle_array_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_idle |-> !arr_arr_ctl.valid);

  a_issue_not_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_uop_ready && !o_mem_req_valid);
`endif

endmodule
