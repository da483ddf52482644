// Control and status registers of the matrix unit.
module mxu_csr
  import mxu_pkg::*, mxu_version_pkg::*;
#(
    // The parameters shadow the package sizes so that reduced arrays report their own.
    /* verilator lint_off VARHIDDEN */
    parameter int ROWS  = mxu_pkg::ROWS,
    parameter int COLS  = mxu_pkg::COLS,
    parameter int LANES = mxu_pkg::LANES
    /* verilator lint_on VARHIDDEN */
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    // The op id is carried for waveforms and the core report only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  csr_cmd_t   i_csr_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    output csr_data_t  o_rdata,
    input  fflags_t    i_fflags_set,
    input  logic       i_trap,
    input  fault_rec_t i_fault_rec,
    input  status_t    i_status,
    output logic       o_gate_en
);

  localparam csr_data_t ID_VALUE = (csr_data_t'(ID_VERSION) << ID_VERSION_LSB) |
      (csr_data_t'(ROWS[7:0]) << ID_ROWS_LSB) | (csr_data_t'(COLS[7:0]) << ID_COLS_LSB) |
      (csr_data_t'(LANES[7:0]) << ID_LANES_LSB);

  logic                      gate_en_r;
  logic       [FFLAGS_W-1:0] fflags_r;
  logic       [FFLAGS_W-1:0] fflags_nxt;
  logic       [FFLAGS_W-1:0] fflags_set;
  fault_rec_t                fault_r;  // last trap, also the restart row
  csr_data_t                 rdata_r;
  csr_data_t                 read_value;
  logic                      write_cfg;
  logic                      write_fflags;

  assign write_cfg = i_csr_cmd.valid && i_csr_cmd.write && (i_csr_cmd.addr == CSR_CFG);
  assign write_fflags = i_csr_cmd.valid && i_csr_cmd.write && (i_csr_cmd.addr == CSR_FFLAGS);

  // STICKY FLAGS
  // A set pulse that meets a write is kept, so no flag raised by an op is lost.
  always_comb begin
    fflags_set                = '0;
    fflags_set[FFLAGS_NX_BIT] = i_fflags_set.inexact;
    fflags_set[FFLAGS_OF_BIT] = i_fflags_set.overflow;
    fflags_set[FFLAGS_NV_BIT] = i_fflags_set.invalid;
    if (write_fflags) begin
      fflags_nxt = i_csr_cmd.wdata[FFLAGS_W-1:0] | fflags_set;
    end else begin
      fflags_nxt = fflags_r | fflags_set;
    end
  end

  // READ MUX
  always_comb begin
    read_value = '0;
    unique case (i_csr_cmd.addr)
      CSR_ID:      read_value = ID_VALUE;
      CSR_CFG:     read_value[CFG_GATE_BIT] = gate_en_r;
      CSR_FFLAGS:  read_value[FFLAGS_W-1:0] = fflags_r;
      CSR_RESTART: read_value[ROW_IDX_W-1:0] = fault_r.row;
      CSR_FAULT_INFO: begin
        read_value[FAULT_ID_LSB+:ID_W]       = fault_r.id;
        read_value[FAULT_TILE_LSB+:TILE_W]   = fault_r.tile;
        read_value[FAULT_WRITE_BIT]          = fault_r.write;
        read_value[FAULT_VALID_BIT]          = fault_r.valid;
        read_value[FAULT_CAUSE_LSB+:CAUSE_W] = fault_r.cause;
      end
      CSR_STATUS: begin
        read_value[STATUS_COUNT_LSB+:$bits(i_status.queue_count)] = i_status.queue_count;
        read_value[STATUS_BUSY_BIT]                               = i_status.busy;
        read_value[STATUS_FREEZE_BIT]                             = i_status.freeze;
      end
      default:     ;
    endcase
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gate_en_r <= 1'b0;
      fflags_r  <= '0;
      fault_r   <= '0;
      rdata_r   <= '0;
    end else begin
      if (write_cfg) begin
        gate_en_r <= i_csr_cmd.wdata[CFG_GATE_BIT];
      end
      fflags_r <= fflags_nxt;
      if (i_trap) begin
        fault_r <= i_fault_rec;
      end
      if (i_csr_cmd.valid && !i_csr_cmd.write) begin
        rdata_r <= read_value;
      end
    end
  end

  assign o_rdata   = rdata_r;
  assign o_gate_en = gate_en_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_command_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_csr_cmd.valid |-> !$isunknown(
      {i_csr_cmd.write, i_csr_cmd.addr}
  ));

  a_flags_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !write_fflags |=> (fflags_r & $past(
      fflags_r
  )) == $past(
      fflags_r
  ));

  a_flags_set_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_fflags_set != '0) |=> (fflags_r & $past(
      fflags_set
  )) == $past(
      fflags_set
  ));

  a_trap_record_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_trap |=> fault_r == $past(
      i_fault_rec
  ));
`endif

endmodule
