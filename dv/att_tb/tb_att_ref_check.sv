module tb_att_ref_check;
  import mxu_att_spec_pkg::*;
  import mxu_att_ref_pkg::*;

  localparam int MAX_REPORTS = 20;

  typedef struct {
    bit        range_row;
    bit [31:0] l_bits;
    bit [31:0] r_bits;
  } line_t;

  mxu_att_mem_image  image;
  mxu_att_ref_model  model;

  string             cases_dir;
  string             case_name;
  bit         [63:0] command_addr;
  bit                expect_reads[bit [63:0]];
  att_o_row_t        expect_rows[$];
  line_t             expect_lines[$];
  bit         [ 1:0] expect_status;
  bit         [ 3:0] expect_cause;
  bit         [ 2:0] expect_flags;

  int                errors;
  int                cases;
  longint            elements;
  int                row_values;

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) $display("FAIL %s: %s", case_name, message);
  endfunction

  // CASE CHECK
  function automatic void check_case();
    int bytes_per, per_row;
    bit [31:0] got, want;

    model.run(command_addr);
    cases++;
    if (model.status != done_status_e'(expect_status) ||
        model.cause != error_cause_e'(expect_cause) || model.flags != expect_flags)
      fail($sformatf("report %0d %0d %03b, expected %0d %0d %03b", model.status, model.cause,
                     model.flags, expect_status, expect_cause, expect_flags));

    // row state
    if (model.status == DONE_OK && expect_lines.size() != int'(model.desc.cfg.g))
      fail($sformatf("%0d row lines for G = %0d", expect_lines.size(), model.desc.cfg.g));
    foreach (expect_lines[g]) begin
      if (g >= LARGEST_G) break;
      if (model.range_row[g] != expect_lines[g].range_row) begin
        fail($sformatf("row %0d range %0b, expected %0b", g, model.range_row[g],
                       expect_lines[g].range_row));
        continue;
      end
      if (expect_lines[g].range_row) continue;
      row_values += 2;
      if (model.l_bits[g] != expect_lines[g].l_bits || model.r_bits[g] != expect_lines[g].r_bits)
        fail($sformatf("row %0d l %08h r %08h, expected %08h %08h", g, model.l_bits[g],
                       model.r_bits[g], expect_lines[g].l_bits, expect_lines[g].r_bits));
    end

    // O rows, element by element
    bytes_per = model.desc.cfg.out_bf16 ? 2 : 4;
    per_row = 64 / bytes_per;
    if (model.o_rows.size() != expect_rows.size())
      fail($sformatf("%0d O rows, expected %0d", model.o_rows.size(), expect_rows.size()));
    foreach (expect_rows[i]) begin
      if (i >= model.o_rows.size()) break;
      if (model.o_rows[i].addr != expect_rows[i].addr)
        fail($sformatf("O row %0d at %016h, expected %016h", i, model.o_rows[i].addr,
                       expect_rows[i].addr));
      for (int e = 0; e < per_row; e++) begin
        got = bytes_per == 2 ? 32'(model.o_rows[i].data[16*e+:16]) : model.o_rows[i].data[32*e+:32];
        want = bytes_per == 2 ? 32'(expect_rows[i].data[16*e+:16]) : expect_rows[i].data[32*e+:32];
        elements++;
        if (got != want) fail($sformatf("O row %0d element %0d %08h, expected %08h", i, e, got, want));
      end
    end

    // read set
    if (model.reads.size() != expect_reads.size())
      fail($sformatf("%0d rows read, expected %0d", model.reads.size(), expect_reads.size()));
    foreach (model.reads[addr])
      if (!expect_reads.exists(addr)) fail($sformatf("reads row %016h", addr));
  endfunction

  // CASE FILES
  function automatic void read_file(string path);
    int fd, code;
    string key;
    bit [63:0] addr;
    bit [511:0] data;
    line_t line;
    bit [3:0] row_index;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while (!$feof(fd)) begin
      code = $fscanf(fd, "%s", key);
      if (code != 1) break;
      case (key)
        "#": while (!$feof(fd) && $fgetc(fd) != "\n");
        "case": begin
          code = $fscanf(fd, "%s", case_name);
          image = new();
          model = new(image);
          expect_reads.delete();
          expect_rows.delete();
          expect_lines.delete();
        end
        "command": code = $fscanf(fd, "%h", command_addr);
        "row", "junk": begin
          code = $fscanf(fd, "%h %h", addr, data);
          image.write_row(addr, data);
          if (key == "row") expect_reads[addr] = 1'b1;
        end
        "report": code = $fscanf(fd, "%h %h %h", expect_status, expect_cause, expect_flags);
        "line": begin
          code = $fscanf(fd, "%h %h %h %h", row_index, line.range_row, line.l_bits, line.r_bits);
          if (int'(row_index) != expect_lines.size()) fail($sformatf("row line %0d out of order", row_index));
          expect_lines.push_back(line);
        end
        "out": begin
          code = $fscanf(fd, "%h %h", addr, data);
          expect_rows.push_back('{addr: addr, data: data});
        end
        "end": check_case();
        default: begin
          fail($sformatf("unknown record %s in %s", key, path));
          break;
        end
      endcase
    end
    $fclose(fd);
  endfunction

  function automatic void check_exp2_table();
    bit [16:0] table_file[1024];
    mxu_att_ref_model reference = new(image);
    $readmemh({cases_dir, "/att_ref_exp2.txt"}, table_file);
    for (int r = 0; r < 1024; r++) begin
      row_values++;
      if (32'(table_file[r]) != reference.exp2_table[r])
        fail($sformatf("T[%0d] %0d, expected %0d", r, reference.exp2_table[r], table_file[r]));
    end
  endfunction

  initial begin
    int fd;
    string file_name;
    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "dv/att_tests/cases";
    image = new();
    case_name = "exp2";
    check_exp2_table();
    fd = $fopen({cases_dir, "/att_ref_index.txt"}, "r");
    if (fd == 0) fail("cannot open the case index");
    else begin
      while ($fscanf(fd, "%s", file_name) == 1) begin
        // the generator's line
        if (file_name == "//") void'($fgets(file_name, fd));
        else read_file({cases_dir, "/", file_name});
      end
      $fclose(fd);
    end
    if (cases == 0) fail("no case ran");
    $display("compared %0d O elements, %0d row values and T entries, %0d cases", elements,
             row_values, cases);
    $display("RESULT: %s", errors == 0 ? "PASS" : "FAIL");
    $finish;
  end

endmodule
