// SHAPES OF A DRAW
typedef enum logic [0:0] {
  LAT_UNIFORM,  // lat_min to lat_max
  LAT_SKEWED    // mostly lat_min to lat_min + 3, with a long tail
} lat_e;

typedef enum logic [2:0] {
  STRIDE_ZERO,  // every row on one address
  STRIDE_HALF,  // 32 bytes, so rows overlap
  STRIDE_ROW,   // 64 bytes
  STRIDE_WIDE,  // 96 bytes to 1 KiB, or negative
  STRIDE_PAGE   // about 4 KiB or more, so rows cross 4 KiB boundaries
} stride_e;

typedef enum logic [1:0] {
  BASE_ALIGNED,
  BASE_HALF,       // 32 bytes off a row boundary
  BASE_PAGE_EDGE,  // one to four rows below a 4 KiB boundary
  BASE_WRAP        // just below 2^64, so later rows wrap to address 0
} base_e;

typedef enum logic [2:0] {
  DEP_NONE,
  DEP_CHAIN,       // MMA on the C of the previous MMA, same format
  DEP_FMT_SWITCH,  // MMA on the C of the previous MMA, other format
  DEP_READ_LOAD,   // MMA reads the tile of the previous LOAD
  DEP_LOAD_READ,   // LOAD into a tile that the previous MMA or STORE reads
  DEP_C_ACCESS     // READC, ZERO, STORE or LOAD of the C of the previous MMA
} dep_e;

typedef enum logic [2:0] {
  FILL_INT,      // random bytes
  FILL_EXTREME,  // 0x80, 0x7F, 0xFF, 0x00 and neighbours
  FILL_SPARSE,   // whole K-slices of zero
  FILL_FP8,      // FP8 bytes by class
  FILL_FP32,     // FP32 words by class, for C tiles
  FILL_ZERO
} fill_e;

localparam addr_t STIM_AREA = 64'h7000_0000;  // LOAD and STORE bases
localparam addr_t STIM_SLOT = 64'h2000;
localparam addr_t PAGE_BYTES = 64'h1000;

// LSU AND CORE CONFIGURATION
// The defaults hold until a test calls randomize(), and they keep the random
// stream of the tests that never do.
class mxu_tb_cfg;
  rand lat_e lat_shape = LAT_UNIFORM;
  rand int lat_min = 4;
  rand int lat_max = 30;
  rand int long_pct = 15;  // skewed: share of responses drawn over the whole range
  rand int reorder_window = N_TAGS;  // a response passes at most this many minus one older ones
  rand int req_ready_pct = 100;
  rand int ready_burst_max = 1;  // ready keeps its value for 1 to this many cycles
  rand int fault_per_mille = 0;  // random LSU faults per 1000 requests
  rand logic [ROWS-1:0] fault_rows = '1;  // rows that random faults may hit
  rand int gap_pct = 0;  // chance of an idle cycle before each offered micro-op
  rand int flush_per_mille = 0;  // random core flushes per 1000 cycles
  int trap_flush_max = 4;  // cycles from the trap to the core's flush
  bit read_back = 1;  // store every tile at the end of the test
  bit flush_on_fault = 0;  // the core flushes in the cycle of each fault response

  constraint c_latency {
    lat_shape == LAT_UNIFORM -> lat_min == 4 && lat_max == 30;
    lat_shape == LAT_SKEWED -> lat_min inside {[4 : 6]} && lat_max inside {[40 : 80]};
    long_pct inside {[5 : 25]};
  }

  constraint c_port {
    reorder_window inside {1, 2, 4, 8, N_TAGS};
    req_ready_pct inside {[40 : 100]};
    ready_burst_max inside {[1 : 12]};
  }

  constraint c_faults {
    fault_per_mille inside {[0 : 20]};
    fault_rows != '0;
  }

  constraint c_core {
    gap_pct inside {[0 : 30]};
    flush_per_mille inside {[0 : 6]};
  }

  // The stream tests stay free of faults and flushes unless they turn this off.
  constraint c_clean {
    fault_per_mille == 0;
    flush_per_mille == 0;
  }

  function string show();
    return $sformatf(
        "latency %s %0d..%0d long %0d%%, window %0d, ready %0d%% bursts to %0d, faults %0d/1000 rows %h, gaps %0d%%, flushes %0d/1000",
        lat_shape.name(), lat_min, lat_max, long_pct, reorder_window, req_ready_pct,
        ready_burst_max, fault_per_mille, fault_rows, gap_pct, flush_per_mille);
  endfunction
endclass

// ONE DRAWN MICRO-OP
// Each mix is a roll in 0..99 cut by the percentages below. A test that
// constrains a field inline turns off that field's mix block first, because
// the two would contradict each other.
class mxu_tb_item;
  rand op_e      kind;
  rand fmt_e     fmt;
  rand bit       a_signed;
  rand bit       b_signed;
  rand bit [1:0] c_tile;
  rand bit [2:0] a_tile;
  rand bit [2:0] b_tile;
  rand bit [3:0] tile;  // LOAD destination, STORE source
  rand bit [3:0] row;  // LOAD and STORE start row, READC row
  rand stride_e  stride_class;
  rand bit [2:0] stride_pick;
  rand base_e    base_class;
  rand bit [3:0] base_slot;
  rand bit [1:0] base_row;
  rand dep_e     dep;
  rand bit [2:0] csr_pick;

  // Rolls in 0..99 are drawn in pre_randomize with $urandom and are constants to
  // the solver. Rolls as rand fields made each call about 50 times slower and
  // skewed the mix.
  bit [6:0] kind_roll;
  bit [6:0] fmt_roll;
  bit [6:0] dep_roll;
  bit [6:0] stride_roll;
  bit [6:0] base_roll;
  bit [6:0] row_roll;
  bit [6:0] tile_roll;
  bit [6:0] ab_roll;

  // MIX PERCENTAGES
  bit [6:0] kind_pct[8] = '{40, 18, 12, 5, 12, 5, 4, 4};  // indexed by op_e
  bit [6:0] fmt_pct[4] = '{35, 25, 20, 20};  // indexed by fmt_e
  bit [6:0] chain_pct = 25;
  bit [6:0] switch_pct = 10;
  bit [6:0] read_load_pct = 15;
  bit [6:0] load_read_pct = 30;
  bit [6:0] load_c_pct = 10;  // LOAD into the C of the previous MMA
  bit [6:0] c_access_pct = 35;  // READC, ZERO and STORE of the C of the previous MMA
  bit [6:0] stride_pct[5] = '{6, 10, 52, 17, 15};  // indexed by stride_e
  bit [6:0] base_pct[4] = '{70, 10, 15, 5};  // indexed by base_e
  bit [6:0] row_zero_pct = 75;  // LOAD and STORE from row 0
  bit [6:0] rsvd_tile_pct = 3;  // LOAD and STORE of tiles 12 to 15
  bit [6:0] same_ab_pct = 12;

  // cut points, set in pre_randomize
  bit [6:0] kind_cut[8];
  bit [6:0] fmt_cut[4];
  bit [6:0] dep_cut[3];
  bit [6:0] load_dep_cut[2];
  bit [6:0] c_access_cut;
  bit [6:0] stride_cut[5];
  bit [6:0] base_cut[4];

  // HISTORY OF EARLIER DRAWS
  bit       have_mma;
  bit [1:0] last_c;
  fmt_e     last_fmt;
  bit [2:0] last_a;
  bit [2:0] last_b;
  bit       have_load;
  bit [2:0] last_load;  // input tile of the last LOAD
  bit       have_store;
  bit [3:0] last_store;

  // RESULT
  uop_t     uop;
  addr_t    base;
  addr_t    stride;
  int       draws;

  // The simulator lets a rand enum take any value of its width, so the named values
  // are constrained here for the mixes that a test turns off.
  constraint c_valid {
    stride_class inside {STRIDE_ZERO, STRIDE_HALF, STRIDE_ROW, STRIDE_WIDE, STRIDE_PAGE};
    dep inside {DEP_NONE, DEP_CHAIN, DEP_FMT_SWITCH, DEP_READ_LOAD, DEP_LOAD_READ, DEP_C_ACCESS};
  }

  constraint c_kind_mix {
    kind_roll < kind_cut[0] -> kind == OP_MMA;
    kind_roll >= kind_cut[0] && kind_roll < kind_cut[1] -> kind == OP_LOAD;
    kind_roll >= kind_cut[1] && kind_roll < kind_cut[2] -> kind == OP_STORE;
    kind_roll >= kind_cut[2] && kind_roll < kind_cut[3] -> kind == OP_ZERO;
    kind_roll >= kind_cut[3] && kind_roll < kind_cut[4] -> kind == OP_READC;
    kind_roll >= kind_cut[4] && kind_roll < kind_cut[5] -> kind == OP_CSRR;
    kind_roll >= kind_cut[5] && kind_roll < kind_cut[6] -> kind == OP_CSRW;
    kind_roll >= kind_cut[6] -> kind == OP_RSVD;
  }

  // dependency shape, drawn per kind
  constraint c_dep_mix {
    kind == OP_MMA && dep_roll < dep_cut[0] -> dep == DEP_CHAIN;
    kind == OP_MMA && dep_roll >= dep_cut[0] && dep_roll < dep_cut[1] -> dep == DEP_FMT_SWITCH;
    kind == OP_MMA && dep_roll >= dep_cut[1] && dep_roll < dep_cut[2] -> dep == DEP_READ_LOAD;
    kind == OP_MMA && dep_roll >= dep_cut[2] -> dep == DEP_NONE;
    kind == OP_LOAD && dep_roll < load_dep_cut[0] -> dep == DEP_LOAD_READ;
    kind == OP_LOAD && dep_roll >= load_dep_cut[0] && dep_roll < load_dep_cut[1] ->
        dep == DEP_C_ACCESS;
    kind == OP_LOAD && dep_roll >= load_dep_cut[1] -> dep == DEP_NONE;
    kind inside {OP_STORE, OP_READC, OP_ZERO} && dep_roll < c_access_cut -> dep == DEP_C_ACCESS;
    kind inside {OP_STORE, OP_READC, OP_ZERO} && dep_roll >= c_access_cut -> dep == DEP_NONE;
  }

  constraint c_dep_rules {
    kind inside {OP_CSRR, OP_CSRW, OP_RSVD} -> dep == DEP_NONE;
    kind == OP_MMA -> dep inside {DEP_NONE, DEP_CHAIN, DEP_FMT_SWITCH, DEP_READ_LOAD};
    kind == OP_LOAD -> dep inside {DEP_NONE, DEP_LOAD_READ, DEP_C_ACCESS};
    kind inside {OP_STORE, OP_READC, OP_ZERO} -> dep inside {DEP_NONE, DEP_C_ACCESS};
    !have_mma -> !(dep inside {DEP_CHAIN, DEP_FMT_SWITCH, DEP_C_ACCESS});
    !have_mma && !have_store -> dep != DEP_LOAD_READ;
    !have_load -> dep != DEP_READ_LOAD;

    dep == DEP_CHAIN -> c_tile == last_c && fmt == last_fmt;
    dep == DEP_FMT_SWITCH -> c_tile == last_c && fmt != last_fmt;
    dep == DEP_READ_LOAD -> a_tile == last_load || b_tile == last_load;
    dep == DEP_LOAD_READ ->
        (have_mma && (tile == 4'(last_a) || tile == 4'(last_b))) ||
        (have_store && tile == last_store);
    dep == DEP_C_ACCESS && kind inside {OP_READC, OP_ZERO} -> c_tile == last_c;
    dep == DEP_C_ACCESS && kind inside {OP_LOAD, OP_STORE} -> tile == {2'b10, last_c};

    // DEP_NONE names an op with none of these relations
    kind == OP_MMA && dep == DEP_NONE && have_mma -> c_tile != last_c;
    kind == OP_MMA && dep == DEP_NONE && have_load -> a_tile != last_load && b_tile != last_load;
    kind == OP_LOAD && dep == DEP_NONE && have_mma ->
        tile != 4'(last_a) && tile != 4'(last_b) && tile != {2'b10, last_c};
    kind == OP_LOAD && dep == DEP_NONE && have_store -> tile != last_store;
    kind == OP_STORE && dep == DEP_NONE && have_mma -> tile != {2'b10, last_c};
    kind inside {OP_READC, OP_ZERO} && dep == DEP_NONE && have_mma -> c_tile != last_c;
  }

  // format of an MMA that does not follow the previous C
  constraint c_fmt_mix {
    kind == OP_MMA && !(dep inside {DEP_CHAIN, DEP_FMT_SWITCH}) && fmt_roll < fmt_cut[0] ->
        fmt == FMT_INT8;
    kind == OP_MMA && !(dep inside {DEP_CHAIN, DEP_FMT_SWITCH}) && fmt_roll >= fmt_cut[0] &&
        fmt_roll < fmt_cut[1] -> fmt == FMT_INT4;
    kind == OP_MMA && !(dep inside {DEP_CHAIN, DEP_FMT_SWITCH}) && fmt_roll >= fmt_cut[1] &&
        fmt_roll < fmt_cut[2] -> fmt == FMT_E4M3;
    kind == OP_MMA && !(dep inside {DEP_CHAIN, DEP_FMT_SWITCH}) && fmt_roll >= fmt_cut[2] ->
        fmt == FMT_E5M2;
  }

  constraint c_ab_mix {
    kind == OP_MMA && ab_roll < same_ab_pct -> a_tile == b_tile;
    kind == OP_MMA && ab_roll >= same_ab_pct -> a_tile != b_tile;
  }

  // A reserved tile only on an op with no dependency shape, which names a real tile
  constraint c_tile_mix {
    kind inside {OP_LOAD, OP_STORE} && dep == DEP_NONE && tile_roll < rsvd_tile_pct ->
        tile >= 4'(N_TILES);
    kind inside {OP_LOAD, OP_STORE} && !(dep == DEP_NONE && tile_roll < rsvd_tile_pct) ->
        tile < 4'(N_TILES);
  }

  constraint c_row_mix {
    kind inside {OP_LOAD, OP_STORE} && row_roll < row_zero_pct -> row == 0;
  }

  constraint c_stride_mix {
    stride_roll < stride_cut[0] -> stride_class == STRIDE_ZERO;
    stride_roll >= stride_cut[0] && stride_roll < stride_cut[1] -> stride_class == STRIDE_HALF;
    stride_roll >= stride_cut[1] && stride_roll < stride_cut[2] -> stride_class == STRIDE_ROW;
    stride_roll >= stride_cut[2] && stride_roll < stride_cut[3] -> stride_class == STRIDE_WIDE;
    stride_roll >= stride_cut[3] -> stride_class == STRIDE_PAGE;
  }

  constraint c_base_mix {
    base_roll < base_cut[0] -> base_class == BASE_ALIGNED;
    base_roll >= base_cut[0] && base_roll < base_cut[1] -> base_class == BASE_HALF;
    base_roll >= base_cut[1] && base_roll < base_cut[2] -> base_class == BASE_PAGE_EDGE;
    base_roll >= base_cut[2] -> base_class == BASE_WRAP;
  }

  function void pre_randomize();
    int sum = 0;
    kind_roll   = 7'($urandom_range(99, 0));
    fmt_roll    = 7'($urandom_range(99, 0));
    dep_roll    = 7'($urandom_range(99, 0));
    stride_roll = 7'($urandom_range(99, 0));
    base_roll   = 7'($urandom_range(99, 0));
    row_roll    = 7'($urandom_range(99, 0));
    tile_roll   = 7'($urandom_range(99, 0));
    ab_roll     = 7'($urandom_range(99, 0));
    foreach (kind_pct[n]) begin
      sum += kind_pct[n];
      kind_cut[n] = 7'(sum);
    end
    sum = 0;
    foreach (fmt_pct[n]) begin
      sum += fmt_pct[n];
      fmt_cut[n] = 7'(sum);
    end
    sum = 0;
    foreach (stride_pct[n]) begin
      sum += stride_pct[n];
      stride_cut[n] = 7'(sum);
    end
    sum = 0;
    foreach (base_pct[n]) begin
      sum += base_pct[n];
      base_cut[n] = 7'(sum);
    end

    // A shape with nothing to depend on gets no share of the roll.
    dep_cut[0]   = have_mma ? chain_pct : 7'd0;
    dep_cut[1]   = dep_cut[0] + (have_mma ? switch_pct : 7'd0);
    dep_cut[2]   = dep_cut[1] + (have_load ? read_load_pct : 7'd0);
    load_dep_cut[0] = (have_mma || have_store) ? load_read_pct : 7'd0;
    load_dep_cut[1] = load_dep_cut[0] + (have_mma ? load_c_pct : 7'd0);
    c_access_cut    = have_mma ? c_access_pct : 7'd0;
  endfunction

  function void post_randomize();
    draws++;
    base   = 0;
    stride = 0;
    case (kind)
      OP_MMA: uop = mk_mma(c_tile, a_tile, b_tile, fmt, a_signed, b_signed);
      OP_LOAD, OP_STORE: begin
        base   = pick_base();
        stride = pick_stride();
        uop    = mk_mem(kind, tile, base, stride, row);
      end
      OP_ZERO: uop = mk_zero(c_tile);
      OP_READC: uop = mk_readc(c_tile, row);
      OP_CSRR: uop = mk_csrr(pick_csr());
      OP_CSRW: uop = mk_csrw(pick_csr(), csr_data_t'($urandom));
      default: uop = uop_blank(OP_RSVD);
    endcase

    if (kind == OP_MMA) begin
      have_mma = 1'b1;
      last_c   = c_tile;
      last_fmt = fmt;
      last_a   = a_tile;
      last_b   = b_tile;
    end
    if (kind == OP_LOAD && int'(tile) < N_IN_TILES) begin
      have_load = 1'b1;
      last_load = tile[2:0];
    end
    if (kind == OP_STORE && int'(tile) < N_TILES) begin
      have_store = 1'b1;
      last_store = tile;
    end
  endfunction

  function addr_t pick_stride();
    addr_t wide[8] = '{64'd128, 64'd192, 64'd96, 64'd1024, -64'sd64, -64'sd128, 64'd640, 64'd256};
    addr_t page[8] = '{64'd4096, 64'd4160, 64'd8192, 64'd4032, -64'sd4096, 64'd16384, 64'd4128,
                       64'd12352};
    case (stride_class)
      STRIDE_ZERO: return 64'd0;
      STRIDE_HALF: return 64'd32;
      STRIDE_ROW:  return 64'd64;
      STRIDE_WIDE: return wide[stride_pick];
      default:     return page[stride_pick];
    endcase
  endfunction

  function addr_t pick_base();
    addr_t slot = STIM_AREA + addr_t'(base_slot) * STIM_SLOT;
    case (base_class)
      BASE_ALIGNED:   return slot + addr_t'(base_row) * ROW_BYTES;
      BASE_HALF:      return slot + addr_t'(base_row) * ROW_BYTES + 32;
      BASE_PAGE_EDGE: return slot + PAGE_BYTES - addr_t'(base_row + 1) * ROW_BYTES;
      default:        return -(addr_t'(base_row + 1) * 4 * ROW_BYTES);
    endcase
  endfunction

  // Listed registers, an unlisted address and the top of the space
  function csr_addr_t pick_csr();
    if (csr_pick < 6) return csr_addr_t'(csr_pick);
    return csr_pick == 6 ? csr_addr_t'(6) : '1;
  endfunction

  function void forget();
    have_mma   = 1'b0;
    have_load  = 1'b0;
    have_store = 1'b0;
  endfunction

  function string show();
    return $sformatf("%s fmt %s c %0d a %0d b %0d tile %0d row %0d stride %s base %s dep %s",
                     kind.name(), fmt.name(), c_tile, a_tile, b_tile, tile, row,
                     stride_class.name(), base_class.name(), dep.name());
  endfunction
endclass

// TILE PAYLOAD
// randomize() draws the fill and the class rates only. The bytes are filled in
// post_randomize with $urandom, which is far faster than the solver.
class mxu_tb_payload;
  rand fill_e    fill;
  bit       [6:0] fill_roll;  // 0..99, drawn in pre_randomize
  rand bit [5:0] zero_pct;
  rand bit [5:0] subnormal_pct;
  rand bit [5:0] max_pct;
  rand bit [3:0] nan_per_mille;
  rand bit [3:0] inf_per_mille;
  rand bit       e5m2;  // FP8 class encodings of E5M2, else E4M3
  bit            c_tile;  // the image is for an accumulator tile

  row_data_t     rows[ROWS];

  constraint c_rates {
    zero_pct <= 25;
    subnormal_pct <= 20;
    max_pct <= 8;
    nan_per_mille <= 2;
    inf_per_mille <= 3;
  }

  constraint c_valid {fill inside {FILL_INT, FILL_EXTREME, FILL_SPARSE, FILL_FP8, FILL_FP32, FILL_ZERO};}

  constraint c_fill_mix {
    !c_tile && fill_roll < 40 -> fill == FILL_INT;
    !c_tile && fill_roll >= 40 && fill_roll < 48 -> fill == FILL_EXTREME;
    !c_tile && fill_roll >= 48 && fill_roll < 56 -> fill == FILL_SPARSE;
    !c_tile && fill_roll >= 56 -> fill == FILL_FP8;
    c_tile && fill_roll < 40 -> fill == FILL_INT;
    c_tile && fill_roll >= 40 && fill_roll < 92 -> fill == FILL_FP32;
    c_tile && fill_roll >= 92 -> fill == FILL_ZERO;
  }

  function void pre_randomize();
    fill_roll = 7'($urandom_range(99, 0));
  endfunction

  function void post_randomize();
    foreach (rows[r]) begin
      for (int n = 0; n < ROW_BYTES / 4; n++) rows[r][32*n+:32] = word();
    end
  endfunction

  function logic [31:0] word();
    logic [31:0] w;
    case (fill)
      FILL_INT:  w = $urandom;
      FILL_ZERO: w = '0;
      FILL_FP32: w = fp32_word();
      FILL_SPARSE: begin
        w = $urandom;
        if ($urandom_range(1, 0) == 0) w = '0;
      end
      default: for (int n = 0; n < 4; n++) w[8*n+:8] = fill == FILL_FP8 ? fp8_byte() : extreme_byte();
    endcase
    return w;
  endfunction

  function logic [7:0] extreme_byte();
    logic [7:0] values[8] = '{8'h80, 8'h7F, 8'hFF, 8'h00, 8'h01, 8'h81, 8'h88, 8'h08};
    return values[$urandom_range(7, 0)];
  endfunction

  function logic [7:0] fp8_byte();
    int pick = $urandom_range(999, 0);
    logic sign = 1'($urandom);
    logic [7:0] value;
    if (pick < 10 * zero_pct) return {sign, 7'h00};
    pick -= 10 * zero_pct;
    if (pick < 10 * subnormal_pct) begin
      if (e5m2) return {sign, 5'h00, 2'($urandom_range(3, 1))};
      return {sign, 4'h0, 3'($urandom_range(7, 1))};
    end
    pick -= 10 * subnormal_pct;
    if (pick < 10 * max_pct) return e5m2 ? {sign, 7'h7B} : {sign, 7'h7E};
    pick -= 10 * max_pct;
    if (pick < nan_per_mille) return e5m2 ? {sign, 5'h1F, 2'($urandom_range(3, 1))} : {sign, 7'h7F};
    pick -= nan_per_mille;
    if (e5m2 && pick < inf_per_mille) return {sign, 7'h7C};

    // normal value, never NaN or infinity in the chosen format
    if (e5m2) return {sign, 5'($urandom_range(30, 1)), 2'($urandom)};
    value = {sign, 4'($urandom_range(15, 1)), 3'($urandom)};
    if (value[6:0] == 7'h7F) value[0] = 1'b0;
    return value;
  endfunction

  // Moderate normals, with zeros, subnormals, values near the overflow
  // threshold, infinities and both kinds of NaN at low rates
  function logic [31:0] fp32_word();
    int pick = $urandom_range(999, 0);
    logic sign = 1'($urandom);
    logic [22:0] fraction = 23'($urandom);
    if (pick < 10 * zero_pct) return {sign, 31'h0};
    pick -= 10 * zero_pct;
    if (pick < 10 * subnormal_pct) return {sign, 8'h00, fraction | 23'h1};
    pick -= 10 * subnormal_pct;
    if (pick < 10 * max_pct) return {sign, 8'($urandom_range(254, 250)), fraction};
    pick -= 10 * max_pct;
    if (pick < nan_per_mille) return {sign, 8'hFF, 1'($urandom), fraction[21:0] | 22'h1};
    pick -= nan_per_mille;
    if (pick < inf_per_mille) return {sign, 8'hFF, 23'h0};
    return {sign, 8'($urandom_range(150, 100)), fraction};
  endfunction

  function string show();
    return $sformatf("%s zero %0d%% subnormal %0d%% max %0d%% nan %0d/1000 inf %0d/1000 %s",
                     fill.name(), zero_pct, subnormal_pct, max_pct, nan_per_mille, inf_per_mille,
                     e5m2 ? "E5M2" : "E4M3");
  endfunction
endclass
