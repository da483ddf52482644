[tasks]
pe_prove pe prove
cell00 arr cell prove
cell01 arr cell prove
cell10 arr cell prove
cell11 arr cell prove
cover

[options]
timeout 900
multiclock on
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 80

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_verilog -formal mxu_fv_clock.v
pe: read_slang -D FORMAL --top mxu_fv_arr -G ROWS=1 -G COLS=1 -G LANES=2 mxu_pkg.sv mxu_clkgate.sv mxu_dp_pkg.sv mxu_unpk.sv mxu_fpal.sv mxu_pe.sv mxu_arr.sv mxu_fv_arr.sv
cell00: read_slang -D FORMAL -D CELL_ROW=0 -D CELL_COL=0 --top mxu_fv_arr -G ROWS=2 -G COLS=2 -G LANES=2 mxu_pkg.sv mxu_clkgate.sv mxu_dp_pkg.sv mxu_unpk.sv mxu_fpal.sv mxu_pe.sv mxu_arr.sv mxu_fv_arr.sv
cell01: read_slang -D FORMAL -D CELL_ROW=0 -D CELL_COL=1 --top mxu_fv_arr -G ROWS=2 -G COLS=2 -G LANES=2 mxu_pkg.sv mxu_clkgate.sv mxu_dp_pkg.sv mxu_unpk.sv mxu_fpal.sv mxu_pe.sv mxu_arr.sv mxu_fv_arr.sv
cell10: read_slang -D FORMAL -D CELL_ROW=1 -D CELL_COL=0 --top mxu_fv_arr -G ROWS=2 -G COLS=2 -G LANES=2 mxu_pkg.sv mxu_clkgate.sv mxu_dp_pkg.sv mxu_unpk.sv mxu_fpal.sv mxu_pe.sv mxu_arr.sv mxu_fv_arr.sv
cell11: read_slang -D FORMAL -D CELL_ROW=1 -D CELL_COL=1 --top mxu_fv_arr -G ROWS=2 -G COLS=2 -G LANES=2 mxu_pkg.sv mxu_clkgate.sv mxu_dp_pkg.sv mxu_unpk.sv mxu_fpal.sv mxu_pe.sv mxu_arr.sv mxu_fv_arr.sv
cover: read_slang -D FORMAL -D CHECK_COVER --top mxu_fv_arr -G ROWS=1 -G COLS=1 -G LANES=2 mxu_pkg.sv mxu_clkgate.sv mxu_dp_pkg.sv mxu_unpk.sv mxu_fpal.sv mxu_pe.sv mxu_arr.sv mxu_fv_arr.sv
prep -top mxu_fv_arr

[files]
../../rtl/mxu_pkg.sv
../../rtl/mxu_clkgate.sv
../../rtl/mxu_dp_pkg.sv
../../rtl/mxu_unpk.sv
../../rtl/mxu_fpal.sv
../../rtl/mxu_pe.sv
../../rtl/mxu_arr.sv
mxu_fv_arr.sv
mxu_fv_clock.v
