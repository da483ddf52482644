// SPARSE MEMORY IMAGE
// Rows are 64 bytes keyed by their aligned address. A row never written reads as a pattern
// of its address, so the reference model and the LSU agree on it.
class mxu_att_tb_mem extends mxu_att_mem;
  row_data_t rows[addr_t];

  static function addr_t row_of(addr_t a);
    return {a[63:6], 6'd0};
  endfunction

  function row_data_t fill(addr_t a);
    row_data_t d;
    for (int n = 0; n < ROW_BYTES / 8; n++) d[64*n+:64] = a ^ 64'hA5A5_5A5A_0F0F_F0F0 ^ (n << 3);
    return d;
  endfunction

  virtual function bit [511:0] read_row(bit [63:0] addr);
    addr_t r = row_of(addr);
    return rows.exists(r) ? rows[r] : fill(r);
  endfunction

  function void write_row(addr_t a, row_data_t d);
    rows[row_of(a)] = d;
  endfunction

  function bit mapped(addr_t a);
    return rows.exists(row_of(a));
  endfunction

  function void write_byte(addr_t a, logic [7:0] b);
    row_data_t d = read_row(a);
    d[8*a[5:0]+:8] = b;
    rows[row_of(a)] = d;
  endfunction

  function logic [7:0] read_byte(addr_t a);
    row_data_t d = read_row(a);
    return d[8*a[5:0]+:8];
  endfunction

  // Little-endian word at any 4-aligned address
  function void write_word(addr_t a, logic [31:0] w);
    for (int n = 0; n < 4; n++) write_byte(a + addr_t'(n), w[8*n+:8]);
  endfunction

  function logic [31:0] read_word(addr_t a);
    logic [31:0] w;
    for (int n = 0; n < 4; n++) w[8*n+:8] = read_byte(a + addr_t'(n));
    return w;
  endfunction
endclass

// MEMORY VIEW
// Rows written here hide those of the base image, which stays as it is.
class mxu_att_tb_view extends mxu_att_tb_mem;
  mxu_att_tb_mem base;

  function new(mxu_att_tb_mem base);
    this.base = base;
  endfunction

  virtual function bit [511:0] read_row(bit [63:0] addr);
    addr_t r = row_of(addr);
    return rows.exists(r) ? rows[r] : base.read_row(r);
  endfunction
endclass
