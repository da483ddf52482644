package mxu_att_spec_pkg;

  // TARGETS (Attention engine verification plan, Targets)
  localparam int LATENCY_ONE_BLOCK_MAX = 400;  // cycles from acceptance to report
  localparam real STREAM_RATE_MIN = 60.0;  // K and V bytes a cycle, one long command
  localparam real BACK_TO_BACK_RATE_MIN = 56.0;  // the same over 16 commands

  // COMMANDS AND MEMORY (Attention engine interface, Commands, Memory access and Abort)
  localparam int QUEUE_DEPTH = 4;  // commands queued that have not started
  localparam int TAGS = 32;  // requests outstanding at most
  localparam int ROW_BYTES = 64;
  localparam int ABORT_READY_MAX = 16;  // cycles from the last outstanding response to ready

  // SIZES (Attention engine interface, Descriptor; Attention engine specification, Buffers)
  localparam int LARGEST_G = 8;
  localparam int LARGEST_D = 128;
  localparam int TOKENS_PER_BLOCK = 16;
  localparam int HALF_SLOTS = 6;  // per K or V buffer, a D = 128 block takes two in a ring

  // DESCRIPTOR (Attention engine interface, Descriptor)
  // One 64-byte row, little-endian, so byte 0 is at bits 7:0.
  typedef struct packed {
    logic [8:0] reserved;    // 31:23
    logic       fence;       // 22
    logic [5:0] page_shift;  // 21:16
    logic [2:0] page_code;   // 15:13
    logic       out_bf16;    // 12
    logic [1:0] v_fmt;       // 11:10
    logic [1:0] k_fmt;       // 9:8
    logic [1:0] q_fmt;       // 7:6
    logic [1:0] d_code;      // 5:4
    logic [3:0] g;           // 3:0
  } descriptor_config_t;

  typedef struct packed {
    descriptor_config_t cfg;           // bytes 60-63
    logic [31:0]        out_scale;     // 56-59
    logic [31:0]        score_scale;   // 52-55
    logic [31:0]        token_stride;  // 48-51
    logic [31:0]        end_token;     // 44-47
    logic [31:0]        start_token;   // 40-43
    logic [63:0]        v_base;        // 32-39
    logic [63:0]        k_base;        // 24-31
    logic [63:0]        bt_addr;       // 16-23
    logic [63:0]        o_addr;        // 8-15
    logic [63:0]        q_addr;        // 0-7
  } descriptor_t;

  localparam logic [1:0] D64_CODE = 2'd0;
  localparam logic [1:0] D128_CODE = 2'd1;
  localparam logic [1:0] E4M3_CODE = 2'd0;
  localparam logic [1:0] E5M2_CODE = 2'd1;
  localparam logic [2:0] LARGEST_PAGE_CODE = 3'd4;  // 256 tokens
  localparam logic [5:0] SMALLEST_PAGE_SHIFT = 6'd6;

  // DESCRIPTOR CHECK (Attention engine interface, Descriptor check)
  typedef enum logic [3:0] {
    ERROR_NONE        = 4'd0,
    ERROR_DESC_ALIGN  = 4'd1,
    ERROR_G           = 4'd2,
    ERROR_D           = 4'd3,
    ERROR_FORMAT      = 4'd4,
    ERROR_PAGE        = 4'd5,
    ERROR_SHIFT       = 4'd6,
    ERROR_RANGE       = 4'd7,
    ERROR_ALIGN       = 4'd8,
    ERROR_STRIDE      = 4'd9,
    ERROR_RESERVED    = 4'd10,
    ERROR_SCORE_SCALE = 4'd11,
    ERROR_OUT_SCALE   = 4'd12
  } error_cause_e;

  // DONE REPORT (Attention engine interface, Done report)
  typedef enum logic [1:0] {
    DONE_OK      = 2'd0,
    DONE_ERROR   = 2'd1,
    DONE_FAULT   = 2'd2,
    DONE_ABORTED = 2'd3
  } done_status_e;

  typedef enum logic [2:0] {
    READ_DESC = 3'd0,
    READ_Q    = 3'd1,
    READ_BT   = 3'd2,
    READ_K    = 3'd3,
    READ_V    = 3'd4,
    WRITE_O   = 3'd5
  } request_stream_e;

  localparam int INVALID_BIT = 0;
  localparam int RANGE_BIT = 1;
  localparam int OVERFLOW_BIT = 2;

  // CANONICAL NAN (Attention engine interface, Special values and flags)
  localparam logic [31:0] FP32_NAN = 32'h7FC0_0000;
  localparam logic [15:0] BF16_NAN = 16'h7FC0;

  // REGISTERS (Attention engine interface, Registers)
  localparam logic [7:0] ID_OFFSET = 8'h00;
  localparam logic [7:0] CAPS_OFFSET = 8'h04;
  localparam logic [7:0] CTRL_OFFSET = 8'h08;
  localparam logic [7:0] STATUS_OFFSET = 8'h0C;
  localparam logic [7:0] BUSY_CYCLES_OFFSET = 8'h10;
  localparam logic [7:0] KV_BYTES_LO_OFFSET = 8'h14;
  localparam logic [7:0] KV_BYTES_HI_OFFSET = 8'h18;
  localparam logic [7:0] CMD_OK_OFFSET = 8'h1C;
  localparam logic [7:0] CMD_ERROR_OFFSET = 8'h20;
  localparam logic [7:0] CMD_FAULT_OFFSET = 8'h24;
  localparam logic [7:0] CMD_ABORTED_OFFSET = 8'h28;

  localparam logic [31:0] ID_RESET = 32'h4154_0001;
  localparam logic [7:0] ID_VERSION = 8'h01;  // bits 7:0
  localparam logic [15:0] ID_TAG = 16'h4154;  // bits 31:16
  localparam logic [31:0] CAPS_RESET = 32'h0004_7FF8;
  localparam int GATE_EN_BIT = 0;  // CTRL
  localparam int BUSY_BIT = 0;  // STATUS
  localparam int ABORTING_BIT = 1;
  localparam int QUEUE_COUNT_LSB = 2;  // bits 4:2

endpackage
