// Shared types, sizes and the CSR map of the matrix unit.
package mxu_pkg;

  // Constants are shared by every unit and by the testbench, so a single build
  // leaves some of them unused.
  /* verilator lint_off UNUSEDPARAM */

  // SIZES
  localparam int ROWS = 16;  // array rows, rows per tile
  localparam int COLS = 16;  // array columns
  localparam int LANES = 4;  // INT8 K pairs per array step
  localparam int STEPS = 16;  // K-slices per tile operation
  localparam int ROW_BYTES = 64;  // memory row, tile row
  localparam int ROW_W = ROW_BYTES * 8;
  localparam int SLICE_W = 32;  // one K-slice of one row
  localparam int WORD_W = 32;  // accumulator element
  localparam int N_IN_TILES = 8;
  localparam int N_C_TILES = 4;
  localparam int N_TILES = N_IN_TILES + N_C_TILES;
  localparam int QUEUE_DEPTH = 8;
  localparam int N_TAGS = 32;
  localparam int N_CTX = 4;

  // WIDTHS
  localparam int ID_W = 8;
  localparam int ADDR_W = 64;
  localparam int TAG_W = $clog2(N_TAGS);
  localparam int CAUSE_W = 4;
  localparam int ROW_IDX_W = 4;
  localparam int STEP_W = 4;
  localparam int TILE_W = 4;
  localparam int IN_TILE_W = 3;
  localparam int C_TILE_W = 2;
  localparam int CSR_ADDR_W = 12;
  localparam int CSR_W = 32;

  // FP8 EXACT WINDOW
  // E4M3 window LSB is 2^-18 and E5M2 window LSB is 2^-32. The largest E5M2 sum
  // of 64 placed products needs 75 bits with sign, one more bit keeps margin.
  localparam int WIN_W = 76;
  localparam int EXP_SUM_W = 6;  // ea + eb of effective biased exponents

  // ARCHITECTURAL SLOTS, relative to the issue cycle t
  localparam int SLOT_DRAIN = 18;  // beat 0 of the drain, beat 1 follows
  localparam int SLOT_VISIBLE = 22;  // every C row and the flags visible
  localparam int SLOT_RESULT = 1;  // READC and CSRR data on the result port

  typedef logic [ID_W-1:0] id_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [CAUSE_W-1:0] cause_t;
  typedef logic [ROW_IDX_W-1:0] row_idx_t;
  typedef logic [STEP_W-1:0] step_t;
  typedef logic [TILE_W-1:0] tile_t;  // 0..7 input tiles, 8..11 accumulator tiles
  typedef logic [IN_TILE_W-1:0] in_tile_t;
  typedef logic [C_TILE_W-1:0] c_tile_t;
  typedef logic [ROW_W-1:0] row_data_t;
  typedef logic [CSR_ADDR_W-1:0] csr_addr_t;
  typedef logic [CSR_W-1:0] csr_data_t;

  typedef enum logic [2:0] {
    OP_MMA   = 3'd0,
    OP_LOAD  = 3'd1,
    OP_STORE = 3'd2,
    OP_ZERO  = 3'd3,
    OP_READC = 3'd4,
    OP_CSRR  = 3'd5,
    OP_CSRW  = 3'd6,
    OP_RSVD  = 3'd7
  } op_e;

  typedef enum logic [1:0] {
    FMT_INT8 = 2'd0,
    FMT_INT4 = 2'd1,
    FMT_E4M3 = 2'd2,
    FMT_E5M2 = 2'd3
  } fmt_e;

  localparam tile_t TILE_C0 = 4'd8;

  // MICRO-OP FROM THE CORE
  typedef struct packed {
    id_t       id;
    op_e       op;
    fmt_e      fmt;        // MMA
    logic      a_signed;   // MMA, INT formats
    logic      b_signed;   // MMA, INT formats
    c_tile_t   c_tile;     // MMA, ZERO, READC
    in_tile_t  a_tile;     // MMA
    in_tile_t  b_tile;     // MMA
    tile_t     tile;       // LOAD destination, STORE source
    row_idx_t  row;        // LOAD and STORE start row, READC row
    addr_t     base;       // LOAD, STORE
    addr_t     stride;     // LOAD, STORE
    csr_addr_t csr_addr;   // CSRR, CSRW
    csr_data_t csr_wdata;  // CSRW
  } uop_t;

  // CORE REPORTS
  typedef struct packed {
    id_t      id;
    logic     fault;
    row_idx_t row;    // restart row, the lowest faulting row
    cause_t   cause;  // cause of the fault on that row
  } mem_done_t;

  typedef struct packed {
    id_t       id;
    row_data_t data;
  } result_t;

  // LSU PORT
  typedef struct packed {
    logic      write;
    tag_t      tag;
    addr_t     addr;
    row_data_t data;
  } mem_req_t;

  typedef struct packed {
    tag_t      tag;
    row_data_t data;
    logic      fault;
    cause_t    cause;
  } mem_rsp_t;

  // SEQ TO TRF, UNPK AND ARR: one K-slice read per cycle of an array slot
  typedef struct packed {
    logic     valid;
    logic     store;        // STORE of an input tile, A port to the store buffer only
    in_tile_t a_tile;
    in_tile_t b_tile;
    step_t    step;
    fmt_e     fmt;
    logic     a_signed;
    logic     b_signed;
    logic     chain_start;  // the op starts a chain, so step 0 loads the accumulator
  } arr_ctl_t;

  // SEQ TO RES at t+18
  typedef struct packed {
    logic    valid;
    c_tile_t c_tile;
    fmt_e    fmt;
  } drain_t;

  // SEQ TO RES: whole-tile clear
  typedef struct packed {
    logic    valid;
    c_tile_t c_tile;
  } czero_t;

  // SEQ TO RES: C row read, data one cycle later
  typedef struct packed {
    logic     valid;
    logic     store;  // to the store buffer, else to the result port
    c_tile_t  c_tile;
    row_idx_t row;
  } crow_rd_t;

  // RES TO LDST AND RESULT PORT
  typedef struct packed {
    logic      valid;
    logic      store;
    row_idx_t  row;
    row_data_t data;
  } crow_rd_data_t;

  // LDST TO TRF
  typedef struct packed {
    logic      valid;
    in_tile_t  tile;
    row_idx_t  row;
    row_data_t data;
  } trf_wr_t;

  // LDST TO RES
  typedef struct packed {
    logic      valid;
    c_tile_t   c_tile;
    row_idx_t  row;
    row_data_t data;
  } crow_wr_t;

  // SEQ TO LDST
  typedef struct packed {
    logic     valid;
    logic     write;  // STORE
    id_t      id;
    tile_t    tile;
    addr_t    base;
    addr_t    stride;
    row_idx_t start_row;
  } mem_cmd_t;

  // LDST TO SEQ: one per LOAD or STORE, when its last response has arrived
  typedef struct packed {
    logic      valid;
    logic      write;
    tile_t     tile;
    mem_done_t report;
  } mem_cpl_t;

  // SEQ TO CSR
  typedef struct packed {
    logic      valid;
    logic      write;
    id_t       id;
    csr_addr_t addr;
    csr_data_t wdata;
  } csr_cmd_t;

  typedef struct packed {
    logic invalid;
    logic overflow;
    logic inexact;
  } fflags_t;

  // Per-output FP side data from fpal, captured with the accumulator pair
  typedef struct packed {
    logic [EXP_SUM_W-1:0] max_exp;       // largest ea + eb over nonzero products, 0 if none
    logic                 nan_in;        // a NaN input reached a product
    logic                 invalid;       // infinity times zero
    logic                 pos_inf;       // a +infinity product
    logic                 neg_inf;       // a -infinity product
    logic                 all_neg_zero;  // every product was -0
  } fp_side_t;

  typedef struct packed {
    logic [WIN_W-1:0] sum;
    logic [WIN_W-1:0] carry;
    fp_side_t         side;
  } pe_out_t;

  // LDST TO SEQ AND CSR: the oldest faulted memory op since the last trap
  typedef struct packed {
    logic     valid;
    id_t      id;
    logic     write;
    tile_t    tile;
    row_idx_t row;
    cause_t   cause;
  } fault_rec_t;

  typedef struct packed {
    logic [3:0] queue_count;
    logic       busy;
    logic       freeze;
  } status_t;

  // CSR MAP
  localparam csr_addr_t CSR_ID = 12'h000;
  localparam csr_addr_t CSR_CFG = 12'h001;
  localparam csr_addr_t CSR_FFLAGS = 12'h002;
  localparam csr_addr_t CSR_RESTART = 12'h003;
  localparam csr_addr_t CSR_FAULT_INFO = 12'h004;
  localparam csr_addr_t CSR_STATUS = 12'h005;

  // CSR FIELDS
  localparam int ID_VERSION_LSB = 0;
  localparam int ID_ROWS_LSB = 8;
  localparam int ID_COLS_LSB = 16;
  localparam int ID_LANES_LSB = 24;
  localparam int CFG_GATE_BIT = 0;
  localparam int FFLAGS_NX_BIT = 0;
  localparam int FFLAGS_OF_BIT = 1;
  localparam int FFLAGS_NV_BIT = 2;
  localparam int FFLAGS_W = 3;
  localparam int FAULT_ID_LSB = 0;
  localparam int FAULT_TILE_LSB = 8;
  localparam int FAULT_WRITE_BIT = 12;
  localparam int FAULT_VALID_BIT = 13;
  localparam int FAULT_CAUSE_LSB = 16;
  localparam int STATUS_COUNT_LSB = 0;
  localparam int STATUS_BUSY_BIT = 4;
  localparam int STATUS_FREEZE_BIT = 5;

  localparam logic [31:0] FP32_QNAN = 32'h7FC0_0000;

  /* verilator lint_on UNUSEDPARAM */

endpackage
