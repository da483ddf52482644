[tasks]
pe_prove pe prove
csa_prove csa
cell00 cell prove
cell01 cell prove
cell10 cell prove
cell11 cell prove
fp00 fp prove
fp01 fp prove
fp10 fp prove
fp11 fp prove
drain0 drain
drain1 drain
drainfp0 fp prove
drainfp1 fp prove
operands stage prove
controls stage prove
idle stage prove
cover
drain_cover
stage_cover

[options]
timeout 1200
multiclock on
prove: mode prove
prove: depth 6
drain: mode prove
drain: depth 6
csa: mode prove
csa: depth 1
cover: mode cover
cover: depth 80
drain_cover: mode cover
drain_cover: depth 80
stage_cover: mode cover
stage_cover: depth 20

[engines]
prove: smtbmc yices
# bitwuzla takes the INT drains in two thirds of the time of yices, and the FP drains far longer
drain: smtbmc bitwuzla
csa: smtbmc yices
cover: smtbmc yices
drain_cover: smtbmc yices
stage_cover: smtbmc yices

[script]
read_verilog -formal mxu_fv_clock.v
pe: read_slang -D FORMAL --top mxu_fv_arr -G ROWS=1 -G COLS=1 -G LANES=2 mxu_pkg.sv mxu_clkgate.sv mxu_dp_pkg.sv mxu_unpk.sv mxu_fpal.sv mxu_pe.sv mxu_arr.sv mxu_fv_arr.sv
csa: read_slang -D FORMAL -D CHECK_CSA --top mxu_fv_arr -G ROWS=1 -G COLS=1 -G LANES=2 mxu_pkg.sv mxu_clkgate.sv mxu_dp_pkg.sv mxu_unpk.sv mxu_fpal.sv mxu_pe.sv mxu_arr.sv mxu_fv_arr.sv
cell00: read_slang -D FORMAL -D CELL_ROW=0 -D CELL_COL=0 --top mxu_fv_arr -G ROWS=2 -G COLS=2 -G LANES=2 mxu_pkg.sv mxu_clkgate.sv mxu_dp_pkg.sv mxu_unpk.sv mxu_fpal.sv mxu_pe.sv mxu_arr.sv mxu_fv_arr.sv
cell01: read_slang -D FORMAL -D CELL_ROW=0 -D CELL_COL=1 --top mxu_fv_arr -G ROWS=2 -G COLS=2 -G LANES=2 mxu_pkg.sv mxu_clkgate.sv mxu_dp_pkg.sv mxu_unpk.sv mxu_fpal.sv mxu_pe.sv mxu_arr.sv mxu_fv_arr.sv
cell10: read_slang -D FORMAL -D CELL_ROW=1 -D CELL_COL=0 --top mxu_fv_arr -G ROWS=2 -G COLS=2 -G LANES=2 mxu_pkg.sv mxu_clkgate.sv mxu_dp_pkg.sv mxu_unpk.sv mxu_fpal.sv mxu_pe.sv mxu_arr.sv mxu_fv_arr.sv
cell11: read_slang -D FORMAL -D CELL_ROW=1 -D CELL_COL=1 --top mxu_fv_arr -G ROWS=2 -G COLS=2 -G LANES=2 mxu_pkg.sv mxu_clkgate.sv mxu_dp_pkg.sv mxu_unpk.sv mxu_fpal.sv mxu_pe.sv mxu_arr.sv mxu_fv_arr.sv
fp00: read_slang -D FORMAL -D CHECK_FP -D CELL_ROW=0 -D CELL_COL=0 --top mxu_fv_arr -G ROWS=2 -G COLS=2 -G LANES=2 mxu_pkg.sv mxu_clkgate.sv mxu_dp_pkg.sv mxu_unpk.sv mxu_fpal.sv mxu_pe.sv mxu_arr.sv mxu_fv_arr.sv
fp01: read_slang -D FORMAL -D CHECK_FP -D CELL_ROW=0 -D CELL_COL=1 --top mxu_fv_arr -G ROWS=2 -G COLS=2 -G LANES=2 mxu_pkg.sv mxu_clkgate.sv mxu_dp_pkg.sv mxu_unpk.sv mxu_fpal.sv mxu_pe.sv mxu_arr.sv mxu_fv_arr.sv
fp10: read_slang -D FORMAL -D CHECK_FP -D CELL_ROW=1 -D CELL_COL=0 --top mxu_fv_arr -G ROWS=2 -G COLS=2 -G LANES=2 mxu_pkg.sv mxu_clkgate.sv mxu_dp_pkg.sv mxu_unpk.sv mxu_fpal.sv mxu_pe.sv mxu_arr.sv mxu_fv_arr.sv
fp11: read_slang -D FORMAL -D CHECK_FP -D CELL_ROW=1 -D CELL_COL=1 --top mxu_fv_arr -G ROWS=2 -G COLS=2 -G LANES=2 mxu_pkg.sv mxu_clkgate.sv mxu_dp_pkg.sv mxu_unpk.sv mxu_fpal.sv mxu_pe.sv mxu_arr.sv mxu_fv_arr.sv
drain0: read_slang -D FORMAL -D DRAIN_COL=0 --top mxu_fv_arr -G ROWS=2 -G COLS=2 -G LANES=2 mxu_pkg.sv mxu_clkgate.sv mxu_dp_pkg.sv mxu_unpk.sv mxu_fpal.sv mxu_pe.sv mxu_arr.sv mxu_fv_arr.sv
drain1: read_slang -D FORMAL -D DRAIN_COL=1 --top mxu_fv_arr -G ROWS=2 -G COLS=2 -G LANES=2 mxu_pkg.sv mxu_clkgate.sv mxu_dp_pkg.sv mxu_unpk.sv mxu_fpal.sv mxu_pe.sv mxu_arr.sv mxu_fv_arr.sv
drainfp0: read_slang -D FORMAL -D CHECK_FP -D DRAIN_COL=0 --top mxu_fv_arr -G ROWS=2 -G COLS=2 -G LANES=2 mxu_pkg.sv mxu_clkgate.sv mxu_dp_pkg.sv mxu_unpk.sv mxu_fpal.sv mxu_pe.sv mxu_arr.sv mxu_fv_arr.sv
drainfp1: read_slang -D FORMAL -D CHECK_FP -D DRAIN_COL=1 --top mxu_fv_arr -G ROWS=2 -G COLS=2 -G LANES=2 mxu_pkg.sv mxu_clkgate.sv mxu_dp_pkg.sv mxu_unpk.sv mxu_fpal.sv mxu_pe.sv mxu_arr.sv mxu_fv_arr.sv
cover: read_slang -D FORMAL -D CHECK_COVER --top mxu_fv_arr -G ROWS=1 -G COLS=1 -G LANES=2 mxu_pkg.sv mxu_clkgate.sv mxu_dp_pkg.sv mxu_unpk.sv mxu_fpal.sv mxu_pe.sv mxu_arr.sv mxu_fv_arr.sv
drain_cover: read_slang -D FORMAL -D CHECK_DRAIN_COVER --top mxu_fv_arr -G ROWS=2 -G COLS=2 -G LANES=2 mxu_pkg.sv mxu_clkgate.sv mxu_dp_pkg.sv mxu_unpk.sv mxu_fpal.sv mxu_pe.sv mxu_arr.sv mxu_fv_arr.sv
operands: read_slang -D FORMAL -D CHECK_OPERANDS --top mxu_fv_arr -G ROWS=2 -G COLS=2 -G LANES=2 mxu_pkg.sv mxu_clkgate.sv mxu_dp_pkg.sv mxu_unpk.sv mxu_fpal.sv mxu_pe.sv mxu_arr.sv mxu_fv_arr.sv
controls: read_slang -D FORMAL -D CHECK_CONTROLS --top mxu_fv_arr -G ROWS=2 -G COLS=2 -G LANES=2 mxu_pkg.sv mxu_clkgate.sv mxu_dp_pkg.sv mxu_unpk.sv mxu_fpal.sv mxu_pe.sv mxu_arr.sv mxu_fv_arr.sv
idle: read_slang -D FORMAL -D CHECK_IDLE --top mxu_fv_arr -G ROWS=2 -G COLS=2 -G LANES=2 mxu_pkg.sv mxu_clkgate.sv mxu_dp_pkg.sv mxu_unpk.sv mxu_fpal.sv mxu_pe.sv mxu_arr.sv mxu_fv_arr.sv
stage_cover: read_slang -D FORMAL -D CHECK_STAGE_COVER --top mxu_fv_arr -G ROWS=2 -G COLS=2 -G LANES=2 mxu_pkg.sv mxu_clkgate.sv mxu_dp_pkg.sv mxu_unpk.sv mxu_fpal.sv mxu_pe.sv mxu_arr.sv mxu_fv_arr.sv
prep -top mxu_fv_arr
# The placed rows become free inputs, bounded only by the lemmas that are assumed.
csa: cutpoint w:u_arr.*.u_pe.placed
fp: cutpoint w:u_arr.*.u_pe.placed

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
