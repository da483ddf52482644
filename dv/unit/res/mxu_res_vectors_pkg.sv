package mxu_res_vectors_pkg;
  import mxu_pkg::*;

  // One line of a result lane vector file
  typedef struct {
    fmt_e              fmt;
    pe_out_t           pe;
    logic [WORD_W-1:0] c;
    logic [WORD_W-1:0] result;
    fflags_t           fflags;
    int                line;
  } lane_vector_t;

  // Appends every vector of one file, and ends the run on a file it cannot open or parse
  function automatic void read_lane_vectors(string bench, string path,
                                            ref lane_vector_t vectors[$]);
    int fd;
    int line_no;
    string text;
    int code;
    logic [WIN_W-1:0] sum;
    logic [WIN_W-1:0] carry;
    logic [10:0] side;
    logic [31:0] c_bits;
    logic [31:0] expect_bits;
    logic [3:0] flag_bits;
    lane_vector_t v;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("RESULT: FAIL %s cannot open %s", bench, path);
      $fatal(1);
    end
    line_no = 0;
    while ($fgets(
        text, fd
    ) > 0) begin
      line_no++;
      if (text.len() < 2 || text[0] == "#") continue;
      if ($sscanf(
              text, "%d %h %h %h %h %h %h", code, sum, carry, side, c_bits, expect_bits, flag_bits
          ) != 7) begin
        $display("RESULT: FAIL %s bad line %0d of %s", bench, line_no, path);
        $fatal(1);
      end
      v.fmt = fmt_e'(code[1:0]);
      v.pe.sum = sum;
      v.pe.carry = carry;
      v.pe.side = fp_side_t'(side);
      v.c = c_bits;
      v.result = expect_bits;
      v.fflags = fflags_t'(flag_bits[2:0]);
      v.line = line_no;
      vectors.push_back(v);
    end
    $fclose(fd);
  endfunction

endpackage
