// Transaction-level reference model of the tiles, memory and registers.
package mxu_ref_pkg;
  import mxu_pkg::*, mxu_version_pkg::*;

  localparam int WORDS = ROW_W / WORD_W;  // accumulator words in a C row
  localparam int FIRST_C_TILE = int'(TILE_C0);

  // Exact FP frame: LSB 2^-149 (smallest FP32 subnormal), wide enough for the
  // largest FP32 C plus the largest E5M2 window sum with sign.
  localparam int FRAME_W = 320;
  localparam int FRAME_LSB_EXP = -149;
  localparam int E4M3_WINDOW_LSB_EXP = -18;
  localparam int E5M2_WINDOW_LSB_EXP = -32;

  typedef logic signed [FRAME_W-1:0] frame_t;
  typedef logic signed [127:0] window_t;
  typedef row_data_t tile_rows_t[ROWS];

  // STATUS fields as the register table gives them
  localparam int STATUS_COUNT_W = 4;  // [3:0]
  localparam int STATUS_BUSY = 4;
  localparam int STATUS_FREEZE = 5;

  // Per-output FP8 classification, as the interface specification describes it
  typedef struct packed {
    logic nan_in;
    logic invalid_product;
    logic pos_inf;
    logic neg_inf;
    logic all_neg_zero;
  } fp_class_t;

  // Issued LOAD or STORE waiting for its memory-done report
  typedef struct packed {
    longint unsigned seq;
    id_t             id;
    logic            write;
    tile_t           tile;
    addr_t           base;
    addr_t           stride;
    row_idx_t        start_row;
  } mem_op_t;

  // Memory op that reported a fault since the last trap
  typedef struct packed {
    longint unsigned seq;
    id_t             id;
    logic            write;
    tile_t           tile;
    row_idx_t        row;
    cause_t          cause;
  } fault_t;

  class mxu_ref_model;

    // ARCHITECTURAL STATE
    tile_rows_t            tile_data    [N_TILES];
    tile_rows_t            tile_known   [N_TILES];

    logic            [7:0] mem_bytes    [ addr_t];  // absent byte is unknown
    logic                  gate_en;
    fflags_t               fflags;
    fflags_t               fflags_known;
    row_idx_t              restart_row;
    csr_data_t             fault_info;

    // IN-FLIGHT BOOKKEEPING
    mem_op_t               mem_ops      [      $];
    row_data_t             store_old    [longint unsigned];  // a STORE row's bytes at its issue
    row_data_t             store_old_known[longint unsigned];
    int                    unsent_rows;  // rows of cut STOREs never sent, with known old bytes
    fault_t                faults       [      $];
    result_t               results      [      $];
    row_data_t             results_known[      $];
    longint unsigned       issue_count;
    int                    queued;  // accepted, not issued and not flushed
    int                    queued_at_start;  // the same at the start of this cycle

    int                    errors;
    string                 last_error;

    function new();
      errors = 0;
      for (int t = 0; t < N_TILES; t++) begin
        for (int r = 0; r < ROWS; r++) begin
          tile_data[t][r]  = '0;
          tile_known[t][r] = '0;
        end
      end
      reset();
    endfunction

    // RESET
    // Memory belongs to the LSU and survives, except rows of a STORE that was in
    // flight, which may or may not have been written.
    function void reset();
      foreach (mem_ops[n]) begin
        if (mem_ops[n].write) forget_store_rows(mem_ops[n], mem_ops[n].start_row);
      end
      mem_ops.delete();
      store_old.delete();
      store_old_known.delete();
      faults.delete();
      results.delete();
      results_known.delete();
      for (int t = 0; t < N_TILES; t++) begin
        for (int r = 0; r < ROWS; r++) tile_known[t][r] = '0;
      end
      gate_en      = 1'b0;
      fflags       = '0;
      fflags_known = '1;
      restart_row  = '0;
      fault_info   = '0;
      issue_count  = 0;
      queued       = 0;
      queued_at_start = 0;
    endfunction

    // MEMORY IMAGE
    function void mem_write(addr_t a, row_data_t d);
      for (int n = 0; n < ROW_BYTES; n++) mem_bytes[a+addr_t'(n)] = d[8*n+:8];
    endfunction

    // Bytes not known are forgotten, so that a later read sees them as unknown.
    function void mem_write_mask(addr_t a, row_data_t d, row_data_t known);
      for (int n = 0; n < ROW_BYTES; n++) begin
        if (&known[8*n+:8]) mem_bytes[a+addr_t'(n)] = d[8*n+:8];
        else mem_bytes.delete(a + addr_t'(n));
      end
    endfunction

    function row_data_t mem_read_mask(addr_t a, output row_data_t known);
      row_data_t d = '0;
      known = '0;
      for (int n = 0; n < ROW_BYTES; n++) begin
        addr_t byte_addr = a + addr_t'(n);
        if (mem_bytes.exists(byte_addr)) begin
          d[8*n+:8]     = mem_bytes[byte_addr];
          known[8*n+:8] = 8'hFF;
        end
      end
      return d;
    endfunction

    function row_data_t mem_read(addr_t a, output bit known);
      row_data_t mask;
      row_data_t d = mem_read_mask(a, mask);
      known = &mask;
      return d;
    endfunction

    function void mem_forget(addr_t a);
      for (int n = 0; n < ROW_BYTES; n++) mem_bytes.delete(a + addr_t'(n));
    endfunction

    // TILES
    function void set_row(int tile, int row, row_data_t d);
      tile_data[tile][row]  = d;
      tile_known[tile][row] = '1;
    endfunction

    function row_data_t get_row(int tile, int row, output bit known);
      known = &tile_known[tile][row];
      return tile_data[tile][row];
    endfunction

    function row_data_t get_row_mask(int tile, int row, output row_data_t known);
      known = tile_known[tile][row];
      return tile_data[tile][row];
    endfunction

    // QUEUE
    // The STATUS count is the queue as it stands at the start of the CSRR's issue
    // cycle, less the CSRR itself, so an accept or flush in that cycle does not show.
    function void accepted();
      queued++;
    endfunction

    function void flushed();
      queued = 0;
    endfunction

    function void cycle_end();
      queued_at_start = queued;
    endfunction

    function int queue_count();
      return queued;
    endfunction

    // ISSUE
    function void issued(uop_t u);
      issue_count++;
      if (queued > 0) queued--;
      case (u.op)
        OP_MMA:  mma(u);
        OP_ZERO: begin
          for (int r = 0; r < ROWS; r++) set_row(FIRST_C_TILE + int'(u.c_tile), r, '0);
        end
        OP_READC: begin
          row_data_t known;
          row_data_t d = get_row_mask(FIRST_C_TILE + int'(u.c_tile), int'(u.row), known);
          push_result(u.id, d, known);
        end
        OP_CSRR: begin
          csr_data_t known;
          csr_data_t value = read_csr(u.csr_addr, known);
          // The CSRR itself was queued at the start of its issue cycle, so an empty
          // queue there means the model lost track of an accept.
          if (u.csr_addr == CSR_STATUS) begin
            if (queued_at_start < 1) begin
              note_error($sformatf(
                         "STATUS read by id %0d with no op queued at the start of its issue cycle",
                         u.id));
            end else begin
              value[STATUS_COUNT_W-1:0] = STATUS_COUNT_W'(queued_at_start - 1);
            end
          end
          push_result(u.id, row_data_t'(value), {{(ROW_W - CSR_W) {1'b1}}, known});
        end
        OP_CSRW: write_csr(u.csr_addr, u.csr_wdata);
        OP_LOAD, OP_STORE: begin
          if (int'(u.tile) < N_TILES) start_mem_op(u);
        end
        default: ;
      endcase
    endfunction

    // Both kinds take effect in program order at issue. The scoreboard keeps
    // every younger op off the rows until the report, and mem_done only takes
    // back the rows that faulted.
    function void start_mem_op(uop_t u);
      mem_op_t op;
      op.seq       = issue_count;
      op.id        = u.id;
      op.write     = (u.op == OP_STORE);
      op.tile      = u.tile;
      op.base      = u.base;
      op.stride    = u.stride;
      op.start_row = u.row;
      mem_ops.push_back(op);

      // Rows can overlap in memory, so every old row is read before any row is written.
      if (op.write) begin
        for (int r = int'(u.row); r < ROWS; r++) begin
          row_data_t known;
          row_data_t d = mem_read_mask(row_address(op, r), known);
          store_old[old_key(op.seq, r)]       = d;
          store_old_known[old_key(op.seq, r)] = known;
        end
      end

      for (int r = int'(u.row); r < ROWS; r++) begin
        addr_t row_addr = row_address(op, r);
        if (op.write) begin
          mem_write_mask(row_addr, tile_data[u.tile][r], tile_known[u.tile][r]);
        end else begin
          row_data_t known;
          tile_data[u.tile][r]  = mem_read_mask(row_addr, known);
          tile_known[u.tile][r] = known;
        end
      end
    endfunction

    static function longint unsigned old_key(longint unsigned seq, int row);
      return seq * longint'(ROWS) + longint'(row);
    endfunction

    function void forget_old(longint unsigned seq);
      for (int r = 0; r < ROWS; r++) begin
        store_old.delete(old_key(seq, r));
        store_old_known.delete(old_key(seq, r));
      end
    endfunction

    static function addr_t row_address(mem_op_t op, int row);
      return op.base + addr_t'(row) * op.stride;
    endfunction

    function void forget_store_rows(mem_op_t op, row_idx_t first);
      for (int r = int'(first); r < ROWS; r++) mem_forget(row_address(op, r));
    endfunction

    // A STORE cut by reset wrote the rows whose requests were taken and answered without a
    // fault. Rows never sent keep their old bytes, and rows sent and not answered are unknown.
    function void cut_store(id_t id, logic [ROWS-1:0] written, logic [ROWS-1:0] sent);
      int found = -1;
      longint unsigned key = 0;
      mem_op_t op;
      foreach (mem_ops[n]) begin
        if (found < 0 && mem_ops[n].id == id && mem_ops[n].write) found = n;
      end
      if (found >= 0) key = old_key(mem_ops[found].seq, int'(mem_ops[found].start_row));
      if (found < 0 || !store_old.exists(key)) begin
        note_error($sformatf("reset cuts a STORE with id %0d that the model does not hold", id));
        return;
      end
      op = mem_ops[found];

      // old bytes first, then the rows that landed, in row order
      for (int r = int'(op.start_row); r < ROWS; r++) begin
        mem_write_mask(row_address(op, r), store_old[old_key(op.seq, r)],
                       store_old_known[old_key(op.seq, r)]);
      end
      for (int r = int'(op.start_row); r < ROWS; r++) begin
        addr_t row_addr = row_address(op, r);
        if (written[r]) begin
          mem_write_mask(row_addr, tile_data[op.tile][r], tile_known[op.tile][r]);
        end else if (sent[r]) begin
          mem_forget(row_addr);
        end else if (store_old_known[old_key(op.seq, r)] == '1) begin
          unsent_rows++;
        end
      end
      forget_old(op.seq);
      mem_ops.delete(found);
    endfunction

    // MEMORY DONE
    function void mem_done(mem_done_t d);
      int found = -1;
      foreach (mem_ops[n]) begin
        if (found < 0 && mem_ops[n].id == d.id) found = n;
      end
      if (found < 0) begin
        note_error($sformatf("memory done for id %0d with no LOAD or STORE in flight", d.id));
        return;
      end

      if (d.fault) begin
        mem_op_t op = mem_ops[found];
        fault_t  rec;
        if (d.row < op.start_row) begin
          note_error($sformatf(
                     "id %0d restart row %0d below start row %0d", d.id, d.row, op.start_row));
        end
        if (op.write) begin
          forget_store_rows(op, d.row);
        end else begin
          for (int r = int'(d.row); r < ROWS; r++) tile_known[op.tile][r] = '0;
        end
        rec.seq   = op.seq;
        rec.id    = op.id;
        rec.write = op.write;
        rec.tile  = op.tile;
        rec.row   = d.row;
        rec.cause = d.cause;
        faults.push_back(rec);
      end else if (d.row != '0 || d.cause != '0) begin
        note_error($sformatf(
                   "id %0d reports row %0d cause %0d without a fault", d.id, d.row, d.cause));
      end
      forget_old(mem_ops[found].seq);
      mem_ops.delete(found);
    endfunction

    // TRAP
    // Takes RESTART and FAULT_INFO from the oldest faulted op in issue order and
    // returns 1 when the id the DUT named is that op.
    function bit trap(id_t id);
      int oldest = -1;
      fault_t rec;
      foreach (faults[n]) begin
        if (oldest < 0 || faults[n].seq < faults[oldest].seq) oldest = n;
      end
      if (oldest < 0) begin
        note_error($sformatf("trap for id %0d with no faulted op", id));
        return 1'b0;
      end
      rec               = faults[oldest];
      restart_row       = rec.row;
      fault_info        = '0;
      fault_info[7:0]   = rec.id;
      fault_info[11:8]  = rec.tile;
      fault_info[12]    = rec.write;
      fault_info[13]    = 1'b1;
      fault_info[19:16] = rec.cause;
      faults.delete();
      if (rec.id != id) begin
        note_error($sformatf("trap names id %0d, oldest faulted op is id %0d", id, rec.id));
        return 1'b0;
      end
      return 1'b1;
    endfunction

    function bit trap_pending();
      return faults.size() != 0;
    endfunction

    function int mem_ops_in_flight();
      return mem_ops.size();
    endfunction

    // RESULTS
    function void push_result(id_t id, row_data_t d, row_data_t known);
      result_t r;
      r.id   = id;
      r.data = d;
      results.push_back(r);
      results_known.push_back(known);
    endfunction

    function bit pop_result_mask(output result_t r, output row_data_t known);
      if (results.size() == 0) begin
        r     = '0;
        known = '0;
        return 1'b0;
      end
      r     = results.pop_front();
      known = results_known.pop_front();
      return 1'b1;
    endfunction

    function bit pop_result(output result_t r);
      row_data_t known;
      return pop_result_mask(r, known);
    endfunction

    // Compares only the known bits
    static function bit row_matches(row_data_t expected, row_data_t known, row_data_t seen);
      return ((expected ^ seen) & known) == '0;
    endfunction

    // CSRS
    function csr_data_t read_csr(csr_addr_t a, output csr_data_t known);
      csr_data_t value = '0;
      known = '1;
      case (a)
        CSR_ID: begin
          value[7:0]   = ID_VERSION;
          value[15:8]  = 8'(ROWS);
          value[23:16] = 8'(COLS);
          value[31:24] = 8'(LANES);
        end
        CSR_CFG: value[CFG_GATE_BIT] = gate_en;
        CSR_FFLAGS: begin
          value[FFLAGS_NX_BIT] = fflags.inexact;
          value[FFLAGS_OF_BIT] = fflags.overflow;
          value[FFLAGS_NV_BIT] = fflags.invalid;
          known[FFLAGS_NX_BIT] = fflags_known.inexact;
          known[FFLAGS_OF_BIT] = fflags_known.overflow;
          known[FFLAGS_NV_BIT] = fflags_known.invalid;
        end
        CSR_RESTART: value[ROW_IDX_W-1:0] = restart_row;
        CSR_FAULT_INFO: value = fault_info;
        // A CSRR waits for every older op and is in flight itself, so busy is
        // set and freeze clear. The count is filled in at issue.
        CSR_STATUS: value[STATUS_BUSY] = 1'b1;
        default: ;
      endcase
      return value;
    endfunction

    function void write_csr(csr_addr_t a, csr_data_t d);
      case (a)
        CSR_CFG: gate_en = d[CFG_GATE_BIT];
        CSR_FFLAGS: begin
          fflags.inexact  = d[FFLAGS_NX_BIT];
          fflags.overflow = d[FFLAGS_OF_BIT];
          fflags.invalid  = d[FFLAGS_NV_BIT];
          fflags_known    = '1;
        end
        default: ;
      endcase
    endfunction

    function void set_cfg(csr_data_t d);
      write_csr(CSR_CFG, d);
    endfunction

    function csr_data_t get_cfg();
      csr_data_t known;
      return read_csr(CSR_CFG, known);
    endfunction

    function fflags_t get_fflags();
      return fflags;
    endfunction

    function fflags_t get_fflags_known();
      return fflags_known;
    endfunction

    // MMA
    function void mma(uop_t u);
      int c = FIRST_C_TILE + int'(u.c_tile);
      bit is_fp = (u.fmt == FMT_E4M3 || u.fmt == FMT_E5M2);
      bit a_row_known[ROWS];
      bit b_row_known[ROWS];
      row_data_t c_rows[ROWS];
      row_data_t c_known[ROWS];

      for (int r = 0; r < ROWS; r++) begin
        a_row_known[r] = &tile_known[int'(u.a_tile)][r];
        b_row_known[r] = &tile_known[int'(u.b_tile)][r];
        c_rows[r]      = tile_data[c][r];
        c_known[r]     = tile_known[c][r];
      end

      for (int i = 0; i < ROWS; i++) begin
        for (int j = 0; j < COLS; j++) begin
          logic [WORD_W-1:0] c_in = c_rows[i][WORD_W*j+:WORD_W];
          logic [WORD_W-1:0] c_out;
          fflags_t flags = '0;
          bit word_known = a_row_known[i] && b_row_known[j] && (&c_known[i][WORD_W*j+:WORD_W]);

          if (is_fp) begin
            c_out = fp_dot(
                tile_data[int'(u.a_tile)][i],
                tile_data[int'(u.b_tile)][j],
                c_in,
                u.fmt == FMT_E5M2,
                flags
            );
            if (word_known) begin
              fflags       = fflags | flags;
              fflags_known = fflags_known | flags;
            end else begin
              fflags_known = fflags_known & fflags;
            end
          end else begin
            c_out = c_in + int_dot(
                tile_data[int'(u.a_tile)][i],
                tile_data[int'(u.b_tile)][j],
                u.fmt == FMT_INT4,
                u.a_signed,
                u.b_signed
            );
          end

          tile_data[c][i][WORD_W*j+:WORD_W]  = c_out;
          tile_known[c][i][WORD_W*j+:WORD_W] = {WORD_W{word_known}};
        end
      end
    endfunction

    // INTEGER DOT PRODUCT, modulo 2^32
    static function logic [31:0] int_dot(row_data_t a, row_data_t b, bit int4, bit a_signed,
                                         bit b_signed);
      logic [31:0] acc = '0;
      if (int4) begin
        for (int k = 0; k < 2 * ROW_BYTES; k++) begin
          int a_value = a_signed ? int'($signed(a[4*k+:4])) : int'({1'b0, a[4*k+:4]});
          int b_value = b_signed ? int'($signed(b[4*k+:4])) : int'({1'b0, b[4*k+:4]});
          acc += 32'(a_value * b_value);
        end
      end else begin
        for (int k = 0; k < ROW_BYTES; k++) begin
          int a_value = a_signed ? int'($signed(a[8*k+:8])) : int'({1'b0, a[8*k+:8]});
          int b_value = b_signed ? int'($signed(b[8*k+:8])) : int'({1'b0, b[8*k+:8]});
          acc += 32'(a_value * b_value);
        end
      end
      return acc;
    endfunction

    // FP8 DECODE
    // Value is sign, significand m and effective biased exponent e, so that
    // |x| = m x 2^(e - 10) for E4M3 and m x 2^(e - 17) for E5M2.
    static function void fp8_decode(logic [7:0] x, bit e5m2, output bit sign, output int m,
                                    output int e, output bit is_nan, output bit is_inf);
      sign   = x[7];
      is_nan = 1'b0;
      is_inf = 1'b0;
      if (e5m2) begin
        e = int'(x[6:2]);
        m = int'(x[1:0]);
        if (e == 31) begin
          is_inf = (m == 0);
          is_nan = (m != 0);
        end
        if (e == 0) e = 1;
        else m += 4;
      end else begin
        e = int'(x[6:3]);
        m = int'(x[2:0]);
        is_nan = (e == 15 && m == 7);
        if (e == 0) e = 1;
        else m += 8;
      end
    endfunction

    // FP8 DOT PRODUCT WITH FP32 C
    static function logic [31:0] fp_dot(row_data_t a, row_data_t b, logic [31:0] c, bit e5m2,
                                        output fflags_t flags);
      fp_class_t cls;
      window_t sum = '0;
      frame_t total;
      bit c_sign = c[31];
      int c_exp = int'(c[30:23]);
      logic [22:0] c_frac = c[22:0];
      bit c_nan = (c_exp == 255) && (c_frac != '0);
      bit c_inf = (c_exp == 255) && (c_frac == '0);
      bit pos_inf;
      bit neg_inf;
      bit inexact;
      bit overflow;
      logic [31:0] res;

      flags            = '0;
      cls              = '0;
      cls.all_neg_zero = 1'b1;

      // products into the window
      for (int k = 0; k < ROW_BYTES; k++) begin
        bit a_sign, b_sign, a_nan, b_nan, a_inf, b_inf;
        int a_m, a_e, b_m, b_e;
        bit p_sign;
        fp8_decode(a[8*k+:8], e5m2, a_sign, a_m, a_e, a_nan, a_inf);
        fp8_decode(b[8*k+:8], e5m2, b_sign, b_m, b_e, b_nan, b_inf);
        p_sign = a_sign ^ b_sign;
        if (a_nan || b_nan) begin
          cls.nan_in       = 1'b1;
          cls.all_neg_zero = 1'b0;
        end else if ((a_inf && !b_inf && b_m == 0) || (b_inf && !a_inf && a_m == 0)) begin
          cls.invalid_product = 1'b1;
          cls.all_neg_zero    = 1'b0;
        end else if (a_inf || b_inf) begin
          if (p_sign) cls.neg_inf = 1'b1;
          else cls.pos_inf = 1'b1;
          cls.all_neg_zero = 1'b0;
        end else if (a_m == 0 || b_m == 0) begin
          if (!p_sign) cls.all_neg_zero = 1'b0;
        end else begin
          window_t magnitude = window_t'(a_m * b_m) <<< (a_e + b_e - 2);
          cls.all_neg_zero = 1'b0;
          if (p_sign) sum -= magnitude;
          else sum += magnitude;
        end
      end

      // special values
      pos_inf = cls.pos_inf || (c_inf && !c_sign);
      neg_inf = cls.neg_inf || (c_inf && c_sign);
      flags.invalid = cls.invalid_product || (pos_inf && neg_inf) || (c_nan && !c_frac[22]);
      if (cls.nan_in || cls.invalid_product || (pos_inf && neg_inf) || c_nan) return FP32_QNAN;
      if (pos_inf) return 32'h7F80_0000;
      if (neg_inf) return 32'hFF80_0000;

      // exact sum in the 2^-149 frame
      total = frame_t'(sum) <<< ((e5m2 ? E5M2_WINDOW_LSB_EXP : E4M3_WINDOW_LSB_EXP) - FRAME_LSB_EXP);
      begin
        frame_t c_magnitude = frame_t'({(c_exp == 0) ? 1'b0 : 1'b1, c_frac}) <<<
            ((c_exp == 0) ? 0 : c_exp - 1);
        if (c_sign) total -= c_magnitude;
        else total += c_magnitude;
      end

      if (total == '0) begin
        bit c_zero = (c_exp == 0) && (c_frac == '0);
        return {cls.all_neg_zero && c_sign && c_zero, 31'd0};
      end

      res            = round_fp32(total, inexact, overflow);
      flags.inexact  = inexact;
      flags.overflow = overflow;
      return res;
    endfunction

    // ROUND TO NEAREST EVEN INTO FP32
    static function logic [31:0] round_fp32(frame_t value, output bit inexact, output bit overflow);
      bit sign = value[FRAME_W-1];
      frame_t magnitude = sign ? -value : value;
      frame_t kept;
      frame_t rest;
      frame_t half;
      int msb = 0;
      int shift;
      int biased;

      for (int n = 0; n < FRAME_W; n++) begin
        if (magnitude[n]) msb = n;
      end
      shift = (msb > 23) ? msb - 23 : 0;
      kept = magnitude >>> shift;
      rest = magnitude - (kept <<< shift);
      half = (shift > 0) ? (frame_t'(1) <<< (shift - 1)) : '0;
      inexact = (rest != '0);
      overflow = 1'b0;

      if (shift > 0 && (rest > half || (rest == half && kept[0]))) kept += 1;
      if (kept[24]) begin
        kept  = kept >>> 1;
        shift = shift + 1;
      end

      // kept below 2^23 only when shift is 0, which is the subnormal range
      biased = kept[23] ? shift + 1 : 0;
      if (biased >= 255) begin
        inexact  = 1'b1;
        overflow = 1'b1;
        return {sign, 8'hFF, 23'd0};
      end
      return {sign, 8'(biased), kept[22:0]};
    endfunction

    function void note_error(string message);
      errors++;
      last_error = message;
      $display("MODEL ERROR: %s", message);
    endfunction

  endclass

endpackage
