package mxu_tb_num_tests_pkg;
  import mxu_pkg::*;
  import mxu_ref_pkg::*;
  import mxu_tb_pkg::*;
  import mxu_tb_tests_pkg::*;
  import mxu_tb_fp_tests_pkg::*;
  import mxu_tb_cases_pkg::*;

  localparam addr_t NUM_AREA = 64'h9000_0000;  // tile images, 4 KiB apart
  localparam addr_t NUM_CASE_AREA = 64'h9100_0000;  // one 16 KiB block per vector case
  localparam addr_t NUM_RESULT_AREA = 64'h9800_0000;
  localparam string NUM_ELEMENT_FILE = "num_elements.txt";
  localparam string NUM_MMA_FILE = "num_mma.txt";
  localparam int MIN_ELEMENTS = 1000;
  localparam int MIN_MMA_CASES = 16;

  // FP8 AND FP32 CODES
  localparam logic [7:0] E4M3_ONE = 8'h38;
  localparam logic [7:0] E5M2_ONE = 8'h3C;
  localparam logic [7:0] E4M3_MAX = 8'h7E;  // 448
  localparam logic [7:0] E5M2_MAX = 8'h7B;  // 57344
  localparam logic [7:0] E5M2_POS_INF = 8'h7C;
  localparam logic [7:0] E5M2_NEG_INF = 8'hFC;
  localparam logic [31:0] FP32_TWO_24 = 32'h4B80_0000;
  localparam logic [31:0] FP32_POS_INF = 32'h7F80_0000;
  localparam logic [31:0] FP32_NEG_INF = 32'hFF80_0000;
  localparam logic [31:0] FP32_MAX_FINITE = 32'h7F7F_FFFF;
  localparam logic [31:0] FP32_NEG_ZERO = 32'h8000_0000;
  localparam int LONG_CHAIN_OPS = 1040;  // unsigned 255 x 255 ops whose sum passes 2^32

  function automatic string cases_dir();
    string dir;
    if (!$value$plusargs("cases=%s", dir)) dir = "dv/tests/cases";
    return dir;
  endfunction

  function automatic row_data_t byte_row(logic [7:0] value);
    return {ROW_BYTES{value}};
  endfunction

  function automatic row_data_t word_row(logic [31:0] word);
    return {WORDS{word}};
  endfunction

  // Row with value in lane k and zero elsewhere
  function automatic row_data_t lane_row(int k, logic [7:0] value);
    row_data_t d = '0;
    d[8*k+:8] = value;
    return d;
  endfunction

  // SHARED NUM TEST BASE
  virtual class mxu_num_base_test extends mxu_fp_base_test;
    function new(mxu_tb_env env, string name);
      super.new(env, name);
    endfunction

    function addr_t image(int tile);
      return NUM_AREA + addr_t'(tile) * 64'h1000;
    endfunction

    function void load_same(int tile, row_data_t row);
      row_data_t rows[ROWS];
      foreach (rows[r]) rows[r] = row;
      load_rows(tile, image(tile), rows);
    endfunction

    // Word j of the READC result of one row, apart from the model
    function void require_word(int number, int j, logic [31:0] expected, string what);
      row_data_t data;
      if (!result_of(number, data)) begin
        fail($sformatf("%s: no READC result", what));
        return;
      end
      require(data[WORD_W*j+:WORD_W] == expected, $sformatf(
              "%s: word %0d is 0x%08h, expected 0x%08h", what, j, data[WORD_W*j+:WORD_W], expected
              ));
    endfunction

    function void require_flags(int number, logic [2:0] expected, string what);
      row_data_t data;
      if (!result_of(number, data)) begin
        fail($sformatf("%s: no FFLAGS result", what));
        return;
      end
      require(data[2:0] == expected, $sformatf(
              "%s: FFLAGS 0x%0h, expected 0x%0h", what, data[2:0], expected));
    endfunction
  endclass

  // MODEL AGAINST THE INDEPENDENT ELEMENT VECTORS
  class num_model_test extends mxu_num_base_test;
    function new(mxu_tb_env env);
      super.new(env, "num_model");
    endfunction

    task body();
      string path = {cases_dir(), "/", NUM_ELEMENT_FILE};
      int fd = $fopen(path, "r");
      string line;
      int lines = 0;
      int checked[string];
      int bad = 0;

      if (fd == 0) begin
        fail($sformatf("cannot read %s", path));
        return;
      end
      while ($fgets(
          line, fd
      ) > 0) begin
        string case_name;
        string fmt_name;
        int a_signed;
        int b_signed;
        row_data_t a;
        row_data_t b;
        logic [31:0] c;
        logic [31:0] expected;
        int nv;
        int of;
        int nx;
        logic [31:0] seen;
        fflags_t flags;
        flags = '0;
        if (line.len() < 2 || line.getc(0) == "#") continue;
        if ($sscanf(
                line,
                "%s %s %d %d %h %h %h %h %d %d %d",
                case_name,
                fmt_name,
                a_signed,
                b_signed,
                a,
                b,
                c,
                expected,
                nv,
                of,
                nx
            ) != 11) begin
          fail($sformatf("%s: cannot parse line %0d", path, lines + 1));
          break;
        end
        lines++;
        case (fmt_name)
          "E4M3", "E5M2": seen = mxu_ref_model::fp_dot(a, b, c, fmt_name == "E5M2", flags);
          "INT8", "INT4": begin
            seen = c + mxu_ref_model::int_dot(a, b, fmt_name == "INT4", a_signed[0], b_signed[0]);
          end
          default: begin
            fail($sformatf("%s: format %s on line %0d", path, fmt_name, lines));
            break;
          end
        endcase
        if (!checked.exists(fmt_name)) checked[fmt_name] = 0;
        checked[fmt_name]++;
        if (seen != expected || flags != {nv[0], of[0], nx[0]}) begin
          bad++;
          if (bad <= 10) begin
            fail($sformatf(
                 "%s %s: model 0x%08h NV %0d OF %0d NX %0d, vector 0x%08h NV %0d OF %0d NX %0d %s",
                 case_name,
                 fmt_name,
                 seen,
                 flags.invalid,
                 flags.overflow,
                 flags.inexact,
                 expected,
                 nv,
                 of,
                 nx,
                 $sformatf("(C 0x%08h)", c)
                 ));
          end
        end
      end
      $fclose(fd);
      $display("%s: %0d elements, %0d differ from the model", path, lines, bad);
      foreach (checked[f]) $display("  %s: %0d", f, checked[f]);
      require(lines >= MIN_ELEMENTS, $sformatf("%s holds %0d elements", path, lines));
      foreach (ALL_FMTS[f]) begin
        require(checked.exists(ALL_FMTS[f].name().substr(4, 7)), $sformatf(
                "no %s element in %s", ALL_FMTS[f].name(), path));
      end
    endtask
  endclass

  // WHOLE-TILE CORNER CASES THROUGH THE UNIT
  class num_vectors_test extends mxu_num_base_test;
    function new(mxu_tb_env env);
      super.new(env, "num_vectors");
    endfunction

    task body();
      string path = {cases_dir(), "/", NUM_MMA_FILE};
      mma_case_t cases[$];
      int flag_reads[$];

      watch_results();
      if (!read_cases(path, cases)) begin
        fail($sformatf("cannot read %s", path));
        return;
      end
      require(cases.size() >= MIN_MMA_CASES, $sformatf("%s holds %0d cases", path, cases.size()));

      // Each case runs alone with FFLAGS cleared, so its flags are its own.
      foreach (cases[n]) begin
        addr_t block = NUM_CASE_AREA + addr_t'(n) * 64'h4000;
        int a_tile = n % N_IN_TILES;
        int b_tile = (n + 3) % N_IN_TILES;
        int c = n % N_C_TILES;
        load_rows(a_tile, block, cases[n].a_rows);
        load_rows(b_tile, block + 64'h400, cases[n].b_rows);
        load_rows(N_IN_TILES + c, block + 64'h800, cases[n].c_rows);
        void'(env.push(mk_csrw(CSR_FFLAGS, '0)));
        void'(env.push(
            mk_mma(c, a_tile, b_tile, cases[n].fmt, cases[n].a_signed, cases[n].b_signed)));
        void'(env.push(mk_store(N_IN_TILES + c, block + 64'hC00)));
        flag_reads.push_back(env.push(mk_csrr(CSR_FFLAGS)));
        if (n % 4 == 3) settle();
      end
      settle();

      foreach (cases[n]) begin
        addr_t block = NUM_CASE_AREA + addr_t'(n) * 64'h4000;
        int bad = 0;
        for (int r = 0; r < ROWS; r++) begin
          row_data_t seen = env.lsu.read_row(block + 64'hC00 + addr_t'(r * ROW_BYTES));
          for (int j = 0; j < WORDS; j++) begin
            logic [31:0] want = cases[n].d_rows[r][WORD_W*j+:WORD_W];
            if (seen[WORD_W*j+:WORD_W] != want) begin
              bad++;
              if (bad <= 4) begin
                fail($sformatf(
                     "%s C[%0d][%0d] is 0x%08h, the vector file says 0x%08h (C was 0x%08h)",
                     cases[n].name,
                     r,
                     j,
                     seen[WORD_W*j+:WORD_W],
                     want,
                     cases[n].c_rows[r][WORD_W*j+:WORD_W]
                     ));
              end
            end
          end
        end
        if (bad > 0) $display("%s: %0d words differ", cases[n].name, bad);
        require_flags(flag_reads[n], {cases[n].flags.invalid, cases[n].flags.overflow,
                                      cases[n].flags.inexact}, cases[n].name);
      end
      $display("%s: %0d cases replayed", path, cases.size());
      env.sb.compare_memory();
      require_compared(cases.size() * ROWS);
    endtask
  endclass

  // ROUNDING, FORMATS AND CHAINS ACROSS BACK-TO-BACK OPS ON ONE C
  class num_chain_test extends mxu_num_base_test;
    function new(mxu_tb_env env);
      super.new(env, "num_chain");
    endfunction

    function void read_row_of(int c, int r, ref int numbers[$]);
      numbers.push_back(env.push(mk_readc(c, r)));
    endfunction

    // Each FP op rounds once. Sixteen ops that each add 1 to 2^24 + 2m must round every sum
    // to even, so a word ends at the next multiple of 4 and not at 2^24 + 2m + 16.
    task tie_chain();
      int mmas[$];
      int reads[$];
      int flags;
      row_data_t c_row;

      load_same(0, lane_row(0, E4M3_ONE));
      load_same(1, lane_row(63, E4M3_ONE));
      load_same(2, lane_row(5, E5M2_ONE));
      load_same(3, lane_row(5, E5M2_ONE));
      for (int j = 0; j < WORDS; j++) begin
        logic [31:0] word = FP32_TWO_24 + 32'(j % 4);  // 2^24 + 2 (j % 4)
        c_row[WORD_W*j+:WORD_W] = (j < 8) ? word : (word | FP32_NEG_ZERO);
      end
      load_same(N_IN_TILES + 1, c_row);
      void'(env.push(mk_csrw(CSR_FFLAGS, '0)));
      settle();

      // Every op has S = 1 in every output, from lane 0 or 63 in E4M3 and lane 5 in E5M2.
      for (int n = 0; n < 16; n++) begin
        bit a_signed = 1'($urandom);
        bit b_signed = 1'($urandom);
        case (n % 4)
          0: mmas.push_back(env.push(mk_mma(1, 0, 0, FMT_E4M3, a_signed, b_signed)));
          1: mmas.push_back(env.push(mk_mma(1, 2, 3, FMT_E5M2, a_signed, b_signed)));
          2: mmas.push_back(env.push(mk_mma(1, 1, 1, FMT_E4M3, a_signed, b_signed)));
          default: mmas.push_back(env.push(mk_mma(1, 3, 2, FMT_E5M2, a_signed, b_signed)));
        endcase
      end
      for (int r = 0; r < ROWS; r++) read_row_of(1, r, reads);
      flags = env.push(mk_csrr(CSR_FFLAGS));
      settle();

      require_gaps(mmas, "tie chain");
      require_c_known(1, "tie chain");
      for (int j = 0; j < 8; j++) begin
        logic [31:0] start = FP32_TWO_24 + 32'(j % 4);
        logic [31:0] rounded = (start + 32'd1) & ~32'd1;  // next multiple of 4 in value
        require_word(reads[0], j, rounded, $sformatf("tie chain C1[0] from 0x%08h", start));
      end
      require_flags(flags, 3'b001, "tie chain");
    endtask

    // INT results read as FP32 and FP results read as INT32, in one back-to-back run
    task format_handoff();
      logic [31:0] starts[WORDS] = '{
          32'h7F7F_FFFF,  // + 1 is +inf
          32'h7F80_0000,  // + 1 is a signalling NaN
          32'h7FBF_FFFF,  // + 1 is the quiet NaN
          32'hFF7F_FFFF,  // + 1 is -inf
          32'h807F_FFFF,  // + 1 is the smallest negative normal
          32'hFFFF_FFFF,  // + 1 is +0
          32'h7FFF_FFFF,  // + 1 is -0
          32'h3F7F_FFFF,  // + 1 is 1.0
          32'h007F_FFFF,  // + 1 is the smallest normal
          32'h0000_0000,  // + 1 is the smallest subnormal
          32'h4B7F_FFFF,  // + 1 is 2^24
          32'hCB7F_FFFF,  // + 1 is -2^24
          32'h7F7F_FFFE,  // + 1 is the largest finite
          32'hFF7F_FFFE,
          32'h8000_0000,
          32'h3F80_0000
      };
      // FP op of zero products, every one -0, which leaves each finite C unchanged
      logic [31:0] after_fp[WORDS] = '{
          FP32_POS_INF,
          FP32_QNAN,
          FP32_QNAN,
          FP32_NEG_INF,
          32'h8080_0000,
          32'h0000_0000,
          FP32_NEG_ZERO,
          32'h3F80_0000,
          32'h0080_0000,
          32'h0000_0001,
          32'h4B80_0000,
          32'hCB80_0000,
          FP32_MAX_FINITE,
          32'hFF7F_FFFF,
          32'h8000_0001,
          32'h3F80_0001
      };
      row_data_t c_row;
      int mmas[$];
      int reads_int[$];
      int reads_fp[$];
      int reads_end[$];
      int flags_fp;
      int flags_end;

      foreach (starts[j]) c_row[WORD_W*j+:WORD_W] = starts[j];
      load_same(N_IN_TILES + 2, c_row);
      load_same(4, lane_row(17, 8'h01));
      load_same(5, byte_row(8'h80));  // -0 in both FP formats
      load_same(6, byte_row(8'h00));
      void'(env.push(mk_csrw(CSR_FFLAGS, '0)));
      settle();

      // INT8 adds 1, then an E4M3 op of -0 products, then INT8 adds 1 and E5M2 adds -0 again
      mmas.push_back(env.push(mk_mma(2, 4, 4, FMT_INT8, 1, 0)));
      mmas.push_back(env.push(mk_mma(2, 5, 6, FMT_E4M3)));
      read_row_of(2, 3, reads_fp);
      flags_fp = env.push(mk_csrr(CSR_FFLAGS));
      settle();
      require_gaps(mmas, "INT8 then E4M3");
      foreach (after_fp[j]) begin
        require_word(reads_fp[0], j, after_fp[j], $sformatf("INT8 then E4M3 from 0x%08h",
                                                            starts[j]));
      end
      require_flags(flags_fp, 3'b100, "INT8 then E4M3, one signalling NaN");

      mmas.delete();
      void'(env.push(mk_csrw(CSR_FFLAGS, '0)));
      mmas.push_back(env.push(mk_mma(2, 4, 4, FMT_INT4, 0, 0)));
      mmas.push_back(env.push(mk_mma(2, 6, 5, FMT_E5M2)));
      mmas.push_back(env.push(mk_mma(2, 4, 4, FMT_INT8, 0, 1)));
      mmas.push_back(env.push(mk_mma(2, 4, 4, FMT_INT8, 1, 1)));
      mmas.push_back(env.push(mk_mma(2, 5, 5, FMT_E4M3)));
      for (int r = 0; r < ROWS; r++) read_row_of(2, r, reads_end);
      flags_end = env.push(mk_csrr(CSR_FFLAGS));
      settle();
      require_gaps(mmas, "INT4, E5M2, INT8 chain, E4M3");
      require_c_known(2, "format handoff");
      require(reads_end.size() == ROWS, "format handoff: not every row read");
    endtask

    // Exact zeros: the sign of a cancelled sum and of -0 products across ops
    task zero_signs();
      row_data_t c_row;
      int mmas[$];
      int reads[$];

      // columns 0 to 7 start at -0, columns 8 to 15 at +0
      c_row = '0;
      for (int j = 0; j < 8; j++) c_row[WORD_W*j+:WORD_W] = FP32_NEG_ZERO;
      load_same(N_IN_TILES + 3, c_row);
      load_same(4, byte_row(8'h80));
      load_same(6, byte_row(8'h00));
      begin
        row_data_t a_rows[ROWS];
        row_data_t b_rows[ROWS];
        // row 0 of A is max, -max alternating, row 1 is max; B is max in every lane
        foreach (a_rows[r]) begin
          a_rows[r] = '0;
          b_rows[r] = byte_row(E4M3_MAX);
        end
        for (int k = 0; k < ROW_BYTES; k++) begin
          a_rows[0][8*k+:8] = (k % 2 != 0) ? E4M3_MAX | 8'h80 : E4M3_MAX;
          a_rows[1][8*k+:8] = (k < 32) ? E4M3_MAX : E4M3_MAX | 8'h80;
        end
        a_rows[2] = byte_row(8'h80);
        load_rows(7, image(7), a_rows);
        load_rows(3, image(3), b_rows);
      end
      settle();

      // -0 products keep -0, +0 products give +0, a cancelled sum gives +0
      mmas.push_back(env.push(mk_mma(3, 4, 6, FMT_E4M3)));
      read_row_of(3, 0, reads);
      mmas.push_back(env.push(mk_mma(3, 6, 6, FMT_E5M2)));
      read_row_of(3, 0, reads);
      settle();
      for (int j = 0; j < WORDS; j++) begin
        require_word(reads[0], j, (j < 8) ? FP32_NEG_ZERO : 32'h0, "-0 products");
        require_word(reads[1], j, 32'h0, "+0 products after -0");
      end

      reads.delete();
      load_same(N_IN_TILES + 3, c_row);
      settle();
      void'(env.push(mk_mma(3, 7, 3, FMT_E4M3)));
      for (int r = 0; r < 3; r++) read_row_of(3, r, reads);
      settle();
      for (int j = 0; j < WORDS; j++) begin
        require_word(reads[0], j, 32'h0, "max and -max cancelled over K");
        require_word(reads[1], j, 32'h0, "32 max and 32 -max cancelled over K");
        require_word(reads[2], j, (j < 8) ? FP32_NEG_ZERO : 32'h0, "-0 times max");
      end
      require_c_known(3, "zero signs");
    endtask

    // A chain of unsigned 255 x 255 ops whose sum passes 2^32 in the accumulator
    task long_int_chain();
      int mmas[$];
      int reads[$];
      logic [31:0] sum;

      load_same(4, byte_row(8'hFF));
      void'(env.push(mk_zero(0)));
      settle();
      for (int n = 0; n < LONG_CHAIN_OPS; n++) begin
        mmas.push_back(env.push(mk_mma(0, 4, 4, FMT_INT8, 0, 0)));
      end
      read_row_of(0, 0, reads);
      read_row_of(0, 15, reads);
      settle();
      require_gaps(mmas, "long INT8 chain");
      sum = 32'(64'(LONG_CHAIN_OPS) * 64'(ROW_BYTES) * 64'd65025);
      for (int j = 0; j < WORDS; j++) begin
        require_word(reads[0], j, sum, "long INT8 chain row 0");
        require_word(reads[1], j, sum, "long INT8 chain row 15");
      end
    endtask

    task body();
      watch_results();
      tie_chain();
      format_handoff();
      zero_signs();
      long_int_chain();
    endtask
  endclass

  // SPECIAL VALUES IN GATED STEPS
  // B row c is +0 outside K-slice c and 1.0 inside it, so cell (r, c) adds nothing in every
  // step but c and its accumulator clock is gated there. A row r holds its special value or
  // its largest value in K-slice r, so the sticky bits and the exponent maximum must still
  // take the products of gated steps.
  class num_gating_test extends mxu_num_base_test;
    function new(mxu_tb_env env);
      super.new(env, "num_gating");
    endfunction

    function logic [7:0] special_of(fmt_e fmt, int r);
      bit e5m2 = (fmt == FMT_E5M2);
      case (r % 4)
        0: return e5m2 ? E5M2_POS_INF : 8'h7F;  // +inf, or the E4M3 NaN
        1: return e5m2 ? 8'hFE : 8'hFF;  // NaN
        2: return e5m2 ? E5M2_NEG_INF : 8'h00;  // -inf, or +0
        default: return 8'h00;  // +0 among -0
      endcase
    endfunction

    function void load_operands(fmt_e fmt);
      row_data_t a_rows[ROWS];
      row_data_t b_rows[ROWS];
      row_data_t c_rows[ROWS];
      logic [7:0] one = (fmt == FMT_E5M2) ? E5M2_ONE : E4M3_ONE;
      logic [7:0] top = (fmt == FMT_E5M2) ? E5M2_MAX : E4M3_MAX;
      logic [31:0] finite_c[4] = '{32'h3F80_0001, 32'h3080_0001, 32'hBF80_0001, 32'h0000_0001};
      for (int r = 0; r < ROWS; r++) begin
        if (r % 8 < 4) begin
          // -0 in every lane but the special one, against C of -0
          a_rows[r] = byte_row(8'h80);
          a_rows[r][8*(LANES*r)+:8] = special_of(fmt, r);
          c_rows[r] = word_row(FP32_NEG_ZERO);
        end else begin
          // the smallest subnormal, and the largest value in K-slice r
          a_rows[r] = byte_row(8'h01);
          for (int k = 0; k < LANES; k++) a_rows[r][8*(LANES*r+k)+:8] = top;
          c_rows[r] = word_row(finite_c[r % 4]);
        end
        b_rows[r] = '0;
        for (int k = 0; k < LANES; k++) b_rows[r][8*(LANES*r+k)+:8] = one;
      end
      load_rows(0, image(0), a_rows);
      load_rows(1, image(1), b_rows);
      load_rows(N_IN_TILES, image(N_IN_TILES), c_rows);
    endfunction

    // Cells of the diagonal meet their special value against 1.0 in step r, which the
    // gating rule leaves open. Step 0 loads, so row 0 is not counted.
    function int open_steps(fmt_e fmt);
      int count = 0;
      for (int r = 1; r < ROWS; r++) begin
        if (r % 8 < 4 && mxu_tb_gate_monitor::fp_special(special_of(fmt, r), fmt)) count++;
      end
      return count;
    endfunction

    task run_pass(fmt_e fmt, bit gate, ref int reads[$], output int flags);
      string label = $sformatf("%s gating %0d", fmt.name(), gate);
      env.gate.clear();
      void'(env.push(mk_csrw(CSR_CFG, csr_data_t'(gate))));
      void'(env.push(mk_csrw(CSR_FFLAGS, '0)));
      load_operands(fmt);
      void'(env.push(mk_mma(0, 0, 1, fmt)));
      for (int r = 0; r < ROWS; r++) read_row_of(0, r, reads);
      flags = env.push(mk_csrr(CSR_FFLAGS));
      settle();
      require_c_known(0, label);

      // B row c is zero outside K-slice c, so with gating on a cell gates in every other step.
      check_gates(label, gate);
      if (gate) begin
        require(env.gate.expected_total >= (STEPS - 2) * ROWS * COLS, $sformatf(
                "%s: only %0d cell steps were due to be gated", label, env.gate.expected_total));
      end
      require(env.gate.no_rule_steps == (gate ? open_steps(fmt) : 0), $sformatf(
              "%s: %0d cell steps left to no rule, %0d expected", label, env.gate.no_rule_steps,
              gate ? open_steps(fmt) : 0));
    endtask

    function void read_row_of(int c, int r, ref int numbers[$]);
      numbers.push_back(env.push(mk_readc(c, r)));
    endfunction

    task body();
      env.gate.enabled = 1'b1;
      watch_results();
      foreach (FP_FMTS[f]) begin
        int reads_off[$];
        int reads_on[$];
        int flags_off;
        int flags_on;
        run_pass(FP_FMTS[f], 1'b0, reads_off, flags_off);
        run_pass(FP_FMTS[f], 1'b1, reads_on, flags_on);
        foreach (reads_off[r]) begin
          row_data_t off;
          row_data_t on;
          bit got = result_of(reads_off[r], off) && result_of(reads_on[r], on);
          require(got && off == on, $sformatf(
                  "%s C0 row %0d differs with gating on", FP_FMTS[f].name(), r));
        end

        // the +0 product of row 3 sits in a gated step of every cell but (3, 3)
        for (int j = 0; j < WORDS; j++) begin
          require_word(reads_on[3], j, 32'h0, $sformatf("%s row 3 gated", FP_FMTS[f].name()));
        end
        if (FP_FMTS[f] == FMT_E5M2) begin
          for (int j = 0; j < WORDS; j++) begin
            logic [31:0] want = (j == 0) ? FP32_POS_INF : FP32_QNAN;
            require_word(reads_on[0], j, want, "E5M2 row 0 gated, infinity times zero");
          end
          require_flags(flags_on, 3'b101, "E5M2 gated");
        end
      end
      void'(env.push(mk_csrw(CSR_CFG, '0)));
    endtask
  endclass

  // RANDOM CORNER STREAM
  // Operands are drawn near the corners: sparse rows of a few lanes, zeros of both signs,
  // the smallest and largest codes, rare NaN and infinity, and C words by class with many
  // of them 2^24 times a power of two, so one product lands on or near a tie.
  class num_random_test extends mxu_num_base_test;
    int ops;
    int loads = 0;

    function new(mxu_tb_env env, string name, int ops);
      super.new(env, name);
      this.ops = ops;
    endfunction

    function logic [7:0] corner_byte();
      case ($urandom_range(9, 0))
        0: return 8'h00;
        1: return 8'h80;
        2: return 8'(($urandom_range(1, 0) << 7) | $urandom_range(3, 1));  // subnormal
        3: return 8'(($urandom_range(1, 0) << 7) | 8'h7B);  // E5M2 max, E4M3 240
        4: return 8'(($urandom_range(1, 0) << 7) | 8'h7E);  // E4M3 max, E5M2 NaN
        5: return 8'(($urandom_range(1, 0) << 7) | 8'h38);  // E4M3 1.0
        6: return 8'(($urandom_range(1, 0) << 7) | 8'h3C);  // E5M2 1.0
        default: return fp_byte(0);
      endcase
    endfunction

    function row_data_t corner_row();
      row_data_t d = '0;
      int pick = $urandom_range(99, 0);
      if (pick < 40) begin
        repeat ($urandom_range(3, 1)) d[8*$urandom_range(ROW_BYTES - 1, 0)+:8] = corner_byte();
      end else if (pick < 70) begin
        for (int k = 0; k < ROW_BYTES; k++) begin
          d[8*k+:8] = ($urandom_range(3, 0) == 0) ? corner_byte() : 8'h00;
        end
      end else if (pick < 85) begin
        for (int k = 0; k < ROW_BYTES; k++) d[8*k+:8] = fp_byte(0);
      end else if (pick < 92) begin
        d = byte_row(corner_byte());
      end else begin
        for (int k = 0; k < ROW_BYTES; k++) d[8*k+:8] = fp_byte(300);
      end
      return d;
    endfunction

    function logic [31:0] corner_word();
      logic [31:0] sign = ($urandom_range(1, 0) != 0) ? FP32_NEG_ZERO : 32'h0;
      case ($urandom_range(11, 0))
        0: return sign;
        1: return sign | 32'($urandom_range(32'h007F_FFFF, 1));
        2: return sign | FP32_MAX_FINITE;
        3: return sign | FP32_POS_INF;
        4: return (($urandom_range(1, 0) != 0) ? FP32_QNAN : 32'h7F80_0001) | sign;
        5, 6, 7: begin
          // 2^24 + m times 2^e, so a product of 2^(e-1) or 2^e meets a tie or an exact sum
          int e = int'($urandom_range(56, 0)) - 40;
          return sign | (32'(150 + e) << 23) | 32'($urandom_range(3, 0));
        end
        8: return sign | (32'($urandom_range(140, 100)) << 23) | (32'($urandom) & 32'h007F_FFFF);
        default: return $urandom;
      endcase
    endfunction

    function void load_corner_tile(int tile);
      row_data_t rows[ROWS];
      foreach (rows[r]) begin
        if (tile >= N_IN_TILES) begin
          for (int j = 0; j < WORDS; j++) rows[r][WORD_W*j+:WORD_W] = corner_word();
        end else begin
          rows[r] = corner_row();
        end
      end
      // Every image gets its own address, because an older LOAD may still read the last one.
      load_rows(tile, NUM_AREA + addr_t'(loads) * 64'h400, rows);
      loads++;
    endfunction

    task body();
      int c = 0;
      int reads[$];
      int mma_count = 0;
      int fp_count = 0;
      int switch_count = 0;
      fmt_e last_fmt = FMT_INT8;

      env.cfg.gap_pct = 5;
      env.cfg.req_ready_pct = 85;
      watch_results();
      for (int t = 0; t < N_TILES; t++) load_corner_tile(t);
      settle();

      for (int n = 0; n < ops; n++) begin
        int pick = $urandom_range(99, 0);
        if (pick < 60) begin
          int roll = $urandom_range(99, 0);
          fmt_e fmt = (roll < 40) ? FMT_E4M3 : (roll < 80) ? FMT_E5M2 :
              (roll < 90) ? FMT_INT8 : FMT_INT4;
          if ($urandom_range(99, 0) >= 65) c = $urandom_range(N_C_TILES - 1, 0);
          else if (fmt != last_fmt && mma_count > 0) switch_count++;
          void'(env.push(mk_mma(c, $urandom_range(7, 0), $urandom_range(7, 0), fmt, 1'($urandom),
                                1'($urandom))));
          mma_count++;
          if (fmt == FMT_E4M3 || fmt == FMT_E5M2) fp_count++;
          last_fmt = fmt;
        end else if (pick < 75) begin
          int c_read = $urandom_range(N_C_TILES - 1, 0);
          reads.push_back(env.push(mk_readc(c_read, $urandom_range(15, 0))));
        end else if (pick < 83) begin
          load_corner_tile($urandom_range(N_IN_TILES - 1, 0));
        end else if (pick < 88) begin
          load_corner_tile(N_IN_TILES + $urandom_range(N_C_TILES - 1, 0));
        end else if (pick < 94) begin
          void'(env.push(mk_csrr(CSR_FFLAGS)));
        end else if (pick < 96) begin
          void'(env.push(mk_csrw(CSR_FFLAGS, '0)));
        end else if (pick < 98) begin
          void'(env.push(mk_csrw(CSR_CFG, csr_data_t'($urandom_range(1, 0)))));
        end else begin
          void'(env.push(mk_store(N_IN_TILES + $urandom_range(N_C_TILES - 1, 0),
                                  NUM_RESULT_AREA + addr_t'(n) * 64'h400)));
        end
      end
      settle();
      $display("%0d MMAs, %0d in FP8, %0d format switches on the same C, %0d READCs", mma_count,
               fp_count, switch_count, reads.size());
      require(fp_count >= ops / 4 && switch_count >= 10, "too few FP ops or format switches drawn");
      require_results(reads);
      void'(env.push(mk_csrw(CSR_CFG, '0)));
    endtask

    function void require_results(int numbers[$]);
      foreach (numbers[n]) begin
        row_data_t data;
        require(result_of(numbers[n], data), $sformatf("no result for READC %0d", n));
      end
    endfunction
  endclass

endpackage
