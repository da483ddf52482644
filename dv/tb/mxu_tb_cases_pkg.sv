package mxu_tb_cases_pkg;
  import mxu_pkg::*;

  localparam int CASE_FILES = 4;
  localparam string CASE_FILE_NAMES[CASE_FILES] = '{
      "mma_int8.txt",
      "mma_int4.txt",
      "mma_e4m3.txt",
      "mma_e5m2.txt"
  };

  // One case of a generated vector file
  typedef struct {
    string     name;
    string     fmt_name;
    fmt_e      fmt;
    bit        a_signed;
    bit        b_signed;
    row_data_t a_rows[ROWS];
    row_data_t b_rows[ROWS];
    row_data_t c_rows[ROWS];
    row_data_t d_rows[ROWS];
    fflags_t   flags;
  } mma_case_t;

  function automatic fmt_e fmt_from_name(string name);
    case (name)
      "INT8":  return FMT_INT8;
      "INT4":  return FMT_INT4;
      "E4M3":  return FMT_E4M3;
      default: return FMT_E5M2;
    endcase
  endfunction

  // Reads every case of one file, returns 0 when the file cannot be opened or has an unknown line
  function automatic bit read_cases(string path, ref mma_case_t cases[$]);
    int fd = $fopen(path, "r");
    string line;
    string key;
    string fmt_name;
    int a_signed;
    int b_signed;
    int row;
    int nv;
    int of;
    int nx;
    row_data_t value;
    mma_case_t current;

    if (fd == 0) return 1'b0;
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() < 2 || line.getc(0) == "#") continue;
      void'($sscanf(line, "%s", key));
      if (key == "case") begin
        void'($sscanf(line, "case %s %s %d %d", current.name, fmt_name, a_signed, b_signed));
        current.fmt_name = fmt_name;
        current.fmt      = fmt_from_name(fmt_name);
        current.a_signed = a_signed[0];
        current.b_signed = b_signed[0];
      end else if (key == "flags") begin
        void'($sscanf(line, "flags %d %d %d", nv, of, nx));
        current.flags = {nv[0], of[0], nx[0]};
        cases.push_back(current);
      end else if (key == "a" || key == "b" || key == "c" || key == "d") begin
        void'($sscanf(line, "%s %d %h", key, row, value));
        case (key)
          "a": current.a_rows[row] = value;
          "b": current.b_rows[row] = value;
          "c": current.c_rows[row] = value;
          default: current.d_rows[row] = value;
        endcase
      end else begin
        $fclose(fd);
        return 1'b0;
      end
    end
    $fclose(fd);
    return 1'b1;
  endfunction

endpackage
