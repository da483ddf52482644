// Register port of the attention engine: ID, capabilities, control, status and counters.
module mxu_att_csr
  import mxu_att_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // REGISTER PORT
    input  logic                  i_reg_valid,
    output logic                  o_reg_ready,
    input  logic                  i_reg_write,
    input  logic [REG_ADDR_W-1:0] i_reg_addr,
    input  logic [     REG_W-1:0] i_reg_wdata,
    output logic                  o_reg_rvalid,
    output logic [     REG_W-1:0] o_reg_rdata,

    // EVENTS AND STATUS
    input  logic            i_done_valid,
    // Only the status of a report is counted.
    /* verilator lint_off UNUSEDSIGNAL */
    input  att_done_t       i_done,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            i_kv_issue,
    input  logic            i_idle,
    input  logic            i_aborting,
    input  logic      [2:0] i_queue_count,
    output logic            o_gate_en
);

  localparam int WORD_LSB = 2;  // byte offsets of 32-bit registers
  localparam int KV_BYTES_W = 2 * REG_W;
  localparam int KV_ROW_LSB = 6;  // 64 bytes a request
  localparam int KV_ROWS_W = KV_BYTES_W - KV_ROW_LSB;
  localparam int KV_LO_ROWS_W = REG_W - KV_ROW_LSB;  // rows held in KV_BYTES_LO
  localparam int N_STATUS = 2 ** STATUS_W;

  typedef logic [REG_W-1:0] reg_t;
  typedef logic [KV_ROWS_W-1:0] kv_rows_t;

  logic                      read_take;
  logic                      write_take;
  logic     [REG_ADDR_W-1:0] reg_addr;
  logic                      write_ctrl;
  logic                      write_busy_cycles;
  logic                      write_kv_lo;
  logic                      write_kv_hi;
  logic     [  N_STATUS-1:0] write_cmd_count;
  logic     [  N_STATUS-1:0] cmd_event;

  logic                      gate_en_r;
  reg_t                      busy_cycles_r;
  reg_t                      busy_cycles_nxt;
  kv_rows_t                  kv_rows_r;  // KV bytes / 64
  kv_rows_t                  kv_rows_nxt;
  logic     [KV_BYTES_W-1:0] kv_bytes;
  kv_rows_t                  kv_rows_base;
  reg_t                      cmd_count_r                 [N_STATUS];
  reg_t                      cmd_count_nxt               [N_STATUS];
  logic                      rvalid_r;
  reg_t                      rdata_r;
  reg_t                      read_value;

  // REQUEST DECODE
  assign o_reg_ready       = i_rst_n;
  assign read_take         = i_reg_valid && o_reg_ready && !i_reg_write;
  assign write_take        = i_reg_valid && o_reg_ready && i_reg_write;
  assign reg_addr          = {i_reg_addr[REG_ADDR_W-1:WORD_LSB], WORD_LSB'(0)};

  assign write_ctrl        = write_take && (reg_addr == REG_CTRL);
  assign write_busy_cycles = write_take && (reg_addr == REG_BUSY_CYCLES);
  assign write_kv_lo       = write_take && (reg_addr == REG_KV_BYTES_LO);
  assign write_kv_hi       = write_take && (reg_addr == REG_KV_BYTES_HI);

  always_comb begin
    for (int s = 0; s < N_STATUS; s++) begin
      write_cmd_count[s] = write_take && (reg_addr == REG_CMD_OK + REG_ADDR_W'(s << WORD_LSB));
      cmd_event[s] = i_done_valid && (i_done.status == status_e'(s));
    end
  end

  // COUNTERS
  // A write clears its register, and an event of the same cycle is counted after
  // the clear so that none is lost. The two KV halves clear on their own.
  assign kv_bytes = {kv_rows_r, KV_ROW_LSB'(0)};
  assign kv_rows_base[KV_ROWS_W-1:KV_LO_ROWS_W] = write_kv_hi ? '0 :
      kv_rows_r[KV_ROWS_W-1:KV_LO_ROWS_W];
  assign kv_rows_base[KV_LO_ROWS_W-1:0] = write_kv_lo ? '0 : kv_rows_r[KV_LO_ROWS_W-1:0];
  assign kv_rows_nxt = kv_rows_base + kv_rows_t'(i_kv_issue);

  assign busy_cycles_nxt = (write_busy_cycles ? reg_t'(0) : busy_cycles_r) + reg_t'(!i_idle);

  always_comb begin
    for (int s = 0; s < N_STATUS; s++) begin
      cmd_count_nxt[s] = (write_cmd_count[s] ? reg_t'(0) : cmd_count_r[s]) + reg_t'(cmd_event[s]);
    end
  end

  // READ MUX
  always_comb begin
    read_value = '0;
    unique case (reg_addr)
      REG_ID:          read_value = ID_VALUE;
      REG_CAPS:        read_value = CAPS_VALUE;
      REG_CTRL:        read_value[CTRL_GATE_EN_BIT] = gate_en_r;
      REG_STATUS: begin
        read_value[STATUS_BUSY_BIT]                        = !i_idle;
        read_value[STATUS_ABORTING_BIT]                    = i_aborting;
        read_value[STATUS_QUEUE_LSB+:$bits(i_queue_count)] = i_queue_count;
      end
      REG_BUSY_CYCLES: read_value = busy_cycles_r;
      REG_KV_BYTES_LO: read_value = kv_bytes[REG_W-1:0];
      REG_KV_BYTES_HI: read_value = kv_bytes[KV_BYTES_W-1:REG_W];
      REG_CMD_OK:      read_value = cmd_count_r[STATUS_OK];
      REG_CMD_ERROR:   read_value = cmd_count_r[STATUS_ERROR];
      REG_CMD_FAULT:   read_value = cmd_count_r[STATUS_FAULT];
      REG_CMD_ABORTED: read_value = cmd_count_r[STATUS_ABORTED];
      default:         ;
    endcase
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gate_en_r     <= 1'b0;
      busy_cycles_r <= '0;
      kv_rows_r     <= '0;
      rvalid_r      <= 1'b0;
      rdata_r       <= '0;
      for (int s = 0; s < N_STATUS; s++) begin
        cmd_count_r[s] <= '0;
      end
    end else begin
      if (write_ctrl) begin
        gate_en_r <= i_reg_wdata[CTRL_GATE_EN_BIT];
      end
      busy_cycles_r <= busy_cycles_nxt;
      kv_rows_r     <= kv_rows_nxt;
      for (int s = 0; s < N_STATUS; s++) begin
        cmd_count_r[s] <= cmd_count_nxt[s];
      end
      rvalid_r <= read_take;
      if (read_take) begin
        rdata_r <= read_value;
      end
    end
  end

  assign o_reg_rvalid = i_rst_n && rvalid_r;
  assign o_reg_rdata  = rdata_r;
  assign o_gate_en    = gate_en_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_reg_ready && !o_reg_rvalid);

  a_rvalid_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reg_rvalid |-> $past(read_take));

  a_read_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_take |=> o_reg_rvalid);

  a_request_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reg_valid |-> !$isunknown(
      {i_reg_write, i_reg_addr}
  ));

  a_busy_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !write_busy_cycles |=> busy_cycles_r == $past(
      busy_cycles_r
  ) + reg_t'($past(
      !i_idle
  )));

  a_kv_rows_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !write_kv_lo && !write_kv_hi |=> kv_rows_r == $past(
      kv_rows_r
  ) + kv_rows_t'($past(
      i_kv_issue
  )));

  a_cleared_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_cmd_count[STATUS_OK] |=> cmd_count_r[STATUS_OK] <= reg_t'(1));

  a_gate_en_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !write_ctrl |=> $stable(gate_en_r));
`endif

endmodule
