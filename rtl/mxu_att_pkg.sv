// Shared types, sizes, codes and the register map of the attention engine.
package mxu_att_pkg;

  import mxu_pkg::addr_t;
  import mxu_pkg::row_data_t;

  // Constants are shared by every unit and by the testbench, so a single build
  // leaves some of them unused.
  /* verilator lint_off UNUSEDPARAM */

  // VERSION
  localparam logic [7:0] ATT_VERSION = 8'h01;
  localparam logic [15:0] ATT_ID_TAG = 16'h4154;  // "AT"

  // SIZES
  localparam int G_MAX = 8;  // query rows
  localparam int D_MAX = 128;  // elements per row
  localparam int BLOCK_TOKENS = 16;
  localparam int CMD_QUEUE_DEPTH = 4;
  localparam int N_BANKS = 2;  // commands in flight past the queue
  localparam int N_HALF_SLOTS = 6;  // 1 KiB each, per buffer
  localparam int SLICE_BYTES = 4;
  localparam int SLICES_PER_ROW = 16;  // 4-byte slices of a 64-byte row
  localparam int KV_WORDS = N_HALF_SLOTS * SLICES_PER_ROW;  // words per buffer bank
  localparam int SCORES_PER_BEAT = 4;
  localparam int PV_LANES = 16;
  localparam int O_WORDS = G_MAX * D_MAX / PV_LANES;  // words per lane RAM and bank
  // The synthesis RAM wrapper maps 128-word and 32-word macros only, so the K, V and O RAMs
  // take 128 words and leave the words above KV_WORDS and O_WORDS unused.
  localparam int RAM_DEPTH = 128;
  localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int P_W = 17;  // weight, 16 fraction bits
  localparam int RESCALE_W = 16;
  localparam int FP32_W = 32;

  // WIDTHS
  localparam int G_W = 4;
  localparam int ROW_SEL_W = $clog2(G_MAX);
  localparam int TOKEN_W = $clog2(BLOCK_TOKENS);
  localparam int HALF_SLOT_W = $clog2(N_HALF_SLOTS);
  localparam int SLICE_W = $clog2(SLICES_PER_ROW);
  localparam int KV_ADDR_W = $clog2(KV_WORDS);
  localparam int O_ADDR_W = $clog2(O_WORDS);
  localparam int TOKEN_IDX_W = 32;
  localparam int STREAM_W = 3;
  localparam int STATUS_W = 2;
  localparam int FLAGS_W = 3;
  localparam int REG_ADDR_W = 8;
  localparam int REG_W = 32;
  localparam int COUNT_W = 6;  // rows of one half-slot or Q bank, 0..32

  typedef logic [FP32_W-1:0] fp32_t;
  typedef logic [P_W-1:0] weight_t;
  typedef logic [BLOCK_TOKENS-1:0] token_mask_t;
  typedef logic [HALF_SLOT_W-1:0] half_slot_t;

  // FORMAT CODES
  localparam logic [1:0] FP8_E4M3 = 2'd0;
  localparam logic [1:0] FP8_E5M2 = 2'd1;
  localparam logic [1:0] D_CODE_64 = 2'd0;
  localparam logic [1:0] D_CODE_128 = 2'd1;
  localparam logic [2:0] PAGE_CODE_MAX = 3'd4;  // 256 tokens
  localparam logic [5:0] PAGE_SHIFT_MIN = 6'd6;

  // STATUS
  typedef enum logic [STATUS_W-1:0] {
    STATUS_OK      = 2'd0,
    STATUS_ERROR   = 2'd1,
    STATUS_FAULT   = 2'd2,
    STATUS_ABORTED = 2'd3
  } status_e;

  // DESCRIPTOR ERROR CAUSES, checked in this order
  typedef enum logic [3:0] {
    CAUSE_NONE        = 4'd0,
    CAUSE_DESC_ALIGN  = 4'd1,
    CAUSE_G           = 4'd2,
    CAUSE_D           = 4'd3,
    CAUSE_FORMAT      = 4'd4,
    CAUSE_PAGE        = 4'd5,
    CAUSE_SHIFT       = 4'd6,
    CAUSE_RANGE       = 4'd7,
    CAUSE_ALIGN       = 4'd8,
    CAUSE_STRIDE      = 4'd9,
    CAUSE_RESERVED    = 4'd10,
    CAUSE_SCORE_SCALE = 4'd11,
    CAUSE_OUT_SCALE   = 4'd12
  } cause_e;

  // REQUEST STREAMS
  typedef enum logic [STREAM_W-1:0] {
    STREAM_DESC = 3'd0,
    STREAM_Q    = 3'd1,
    STREAM_BT   = 3'd2,
    STREAM_K    = 3'd3,
    STREAM_V    = 3'd4,
    STREAM_O    = 3'd5
  } stream_e;

  localparam int FLAG_INVALID = 0;
  localparam int FLAG_RANGE = 1;
  localparam int FLAG_OVERFLOW = 2;
  typedef logic [FLAGS_W-1:0] flags_t;

  // COMMAND PORT
  typedef struct packed {
    mxu_pkg::id_t id;
    addr_t        desc_addr;
  } att_cmd_t;

  typedef struct packed {
    mxu_pkg::id_t    id;
    status_e         status;
    mxu_pkg::cause_t cause;
    stream_e         stream;
    flags_t          flags;
    addr_t           addr;
  } att_done_t;

  // DESCRIPTOR, one little-endian row, the last field at byte 0
  typedef struct packed {
    logic [8:0] reserved;
    logic       fence;
    logic [5:0] page_shift;
    logic [2:0] page_code;
    logic       out_bf16;
    logic [1:0] v_fmt;
    logic [1:0] k_fmt;
    logic [1:0] q_fmt;
    logic [1:0] d_code;
    logic [3:0] g;
  } att_config_t;

  typedef struct packed {
    att_config_t            cfg;
    fp32_t                  out_scale;
    fp32_t                  score_scale;
    logic [31:0]            token_stride;
    logic [TOKEN_IDX_W-1:0] end_token;
    logic [TOKEN_IDX_W-1:0] start_token;
    addr_t                  v_base;
    addr_t                  k_base;
    addr_t                  bt_addr;
    addr_t                  o_addr;
    addr_t                  q_addr;
  } att_desc_t;

  // CHECKED COMMAND CONTEXT, one per bank
  typedef struct packed {
    logic                   valid;
    mxu_pkg::id_t           id;
    logic [G_W-1:0]         g;             // 1..8
    logic                   d128;
    logic                   q_e5m2;
    logic                   k_e5m2;
    logic                   v_e5m2;
    logic                   out_bf16;
    logic [2:0]             page_code;     // log2(tokens per page) - 4
    logic [5:0]             page_shift;
    logic                   fence;
    addr_t                  q_addr;
    addr_t                  o_addr;
    addr_t                  bt_addr;
    addr_t                  k_base;
    addr_t                  v_base;
    logic [TOKEN_IDX_W-1:0] start_token;
    logic [TOKEN_IDX_W-1:0] end_token;
    logic [31:0]            token_stride;
    fp32_t                  score_scale;
    fp32_t                  out_scale;
  } att_ctx_t;

  // READ REQUESTS AND RESPONSES INSIDE THE ENGINE
  // dest.token holds the token of a K or V row, or {row, half} of a Q row. dest.slot
  // holds the half-slot of a K or V row, or the buffer entry of a block-table row.
  typedef struct packed {
    logic                   v;
    logic [HALF_SLOT_W-1:0] slot;
    logic [TOKEN_W-1:0]     token;
  } att_dest_t;

  typedef struct packed {
    logic      valid;
    addr_t     addr;
    logic      bank;
    att_dest_t dest;
  } att_rd_req_t;

  typedef struct packed {
    logic      valid;
    logic      bank;
    att_dest_t dest;
    row_data_t data;
    logic      fault;
  } att_rd_rsp_t;

  typedef struct packed {
    logic      valid;
    addr_t     addr;
    logic      bank;
    row_data_t data;
  } att_wr_req_t;

  typedef struct packed {
    logic            valid;
    stream_e         stream;
    addr_t           addr;
    mxu_pkg::cause_t cause;
  } att_fault_t;

  // BLOCKS
  typedef struct packed {
    logic        bank;
    logic        d128;
    token_mask_t mask;
    logic        first;  // first block of the command
    logic        last;   // last block of the command
  } att_blk_t;

  // walker to kvb: reserve the half-slots of one block
  typedef struct packed {
    logic                   valid;
    logic                   v;
    logic [HALF_SLOT_W-1:0] start;
    att_blk_t               blk;
  } att_alloc_t;

  // walker to kvb: the rows requested for one block, after its last request
  typedef struct packed {
    logic                   valid;
    logic                   v;
    logic [HALF_SLOT_W-1:0] start;
    logic [COUNT_W-1:0]     count;
  } att_close_t;

  // kvb to a consumer: the oldest block of a buffer
  typedef struct packed {
    logic                   valid;  // every row of the block has arrived
    logic [HALF_SLOT_W-1:0] start;
    att_blk_t               blk;
  } att_head_t;

  typedef struct packed {
    logic                   valid;
    logic [HALF_SLOT_W-1:0] slot;
    logic [SLICE_W-1:0]     slice;
  } att_slice_rd_t;

  typedef logic [BLOCK_TOKENS-1:0][SLICE_BYTES*8-1:0] att_slice_t;

  // walker to qk: the Q rows requested for a bank
  typedef struct packed {
    logic               valid;
    logic               bank;
    logic [COUNT_W-1:0] count;
  } att_q_close_t;

  // qk to smx: four scaled scores of one row
  typedef struct packed {
    logic valid;
    att_blk_t blk;
    logic [ROW_SEL_W-1:0] row;
    logic [1:0] group;  // tokens 4 group .. 4 group + 3
    logic q_nan;  // Q row `row` of the bank is not finite, rows < G only
    logic k_nan;  // an unmasked K row of the block is not finite
    logic [SCORES_PER_BEAT-1:0][FP32_W-1:0] t;
  } att_score_t;

  // smx to pv: the weights of one block
  typedef struct packed {
    att_blk_t                                    blk;
    logic [G_MAX-1:0][RESCALE_W-1:0]             rescale;  // m - m_old, 0 on a first block
    logic [G_MAX-1:0][BLOCK_TOKENS-1:0][P_W-1:0] p;
  } att_pblk_t;

  typedef struct packed {
    logic valid;
    logic bank;
  } att_bank_evt_t;

  // smx to out: the row state of a bank, stable from lfin to the bank's next first block
  typedef struct packed {
    logic [G_MAX-1:0][FP32_W-1:0] l;
    logic [G_MAX-1:0]             row_nan;
    logic                         invalid;  // Q or K
    logic                         range;
  } att_rows_t;

  typedef struct packed {
    logic                valid;
    logic                bank;
    logic [O_ADDR_W-1:0] addr;
  } att_o_rd_t;

  typedef struct packed {
    logic   valid;
    logic   bank;
    flags_t flags;
  } att_out_done_t;

  // REGISTER MAP, byte offsets
  localparam logic [REG_ADDR_W-1:0] REG_ID = 8'h00;
  localparam logic [REG_ADDR_W-1:0] REG_CAPS = 8'h04;
  localparam logic [REG_ADDR_W-1:0] REG_CTRL = 8'h08;
  localparam logic [REG_ADDR_W-1:0] REG_STATUS = 8'h0C;
  localparam logic [REG_ADDR_W-1:0] REG_BUSY_CYCLES = 8'h10;
  localparam logic [REG_ADDR_W-1:0] REG_KV_BYTES_LO = 8'h14;
  localparam logic [REG_ADDR_W-1:0] REG_KV_BYTES_HI = 8'h18;
  localparam logic [REG_ADDR_W-1:0] REG_CMD_OK = 8'h1C;
  localparam logic [REG_ADDR_W-1:0] REG_CMD_ERROR = 8'h20;
  localparam logic [REG_ADDR_W-1:0] REG_CMD_FAULT = 8'h24;
  localparam logic [REG_ADDR_W-1:0] REG_CMD_ABORTED = 8'h28;

  localparam logic [REG_W-1:0] ID_VALUE = {ATT_ID_TAG, 8'h00, ATT_VERSION};
  localparam logic [REG_W-1:0] CAPS_VALUE = 32'h0004_7FF8;
  localparam int CTRL_GATE_EN_BIT = 0;
  localparam int STATUS_BUSY_BIT = 0;
  localparam int STATUS_ABORTING_BIT = 1;
  localparam int STATUS_QUEUE_LSB = 2;

  localparam fp32_t FP32_QNAN = 32'h7FC0_0000;
  localparam logic [15:0] BF16_QNAN = 16'h7FC0;

  // LEADING ZEROS
  // The count takes a fixed 128-bit value. A caller places its value at the top and fills the
  // bits below with ones, so a zero value counts its own width.
  localparam int LEAD_W = 128;
  localparam int LEAD_COUNT_W = $clog2(LEAD_W);

  /* verilator lint_on UNUSEDPARAM */

  // At level l, node k holds the count of bits k 2^l to (k + 1) 2^l - 1. A pair merges into
  // the count of its upper node, or the upper width plus the lower count if the upper is empty.
  function automatic logic [LEAD_COUNT_W-1:0] leading_zeros(input logic [LEAD_W-1:0] value);
    logic [LEAD_W-1:0]                   found;
    logic [LEAD_W-1:0][LEAD_COUNT_W-1:0] zeros;
    found = value;
    zeros = '0;
    for (int level = 0; level < LEAD_COUNT_W; level++) begin
      for (int k = 0; k < (LEAD_W >> (level + 1)); k++) begin
        zeros[k] = found[2*k+1] ? zeros[2*k+1] : (zeros[2*k] | LEAD_COUNT_W'(1 << level));
        found[k] = found[2*k+1] || found[2*k];
      end
    end
    return zeros[0];
  endfunction

  // HALF-SLOT RING
  function automatic half_slot_t ring_next(input half_slot_t slot, input logic two);
    logic [HALF_SLOT_W:0] sum;
    sum = {1'b0, slot} + (two ? (HALF_SLOT_W + 1)'(2) : (HALF_SLOT_W + 1)'(1));
    if (int'(sum) >= N_HALF_SLOTS) begin
      sum = sum - (HALF_SLOT_W + 1)'(N_HALF_SLOTS);
    end
    return half_slot_t'(sum);
  endfunction

endpackage
