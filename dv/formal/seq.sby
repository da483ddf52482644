[tasks]
queue_prove queue prove
order_prove order pdr
slots_prove slots pdr
order_kind order kind
slots_kind slots kind
order_bmc order bmc
slots_bmc slots bmc
cover

[options]
~kind: timeout 900
prove: mode prove
prove: depth 6
pdr: mode prove
kind: mode prove
kind: depth 24
kind: timeout 1800
bmc: mode bmc
bmc: depth 64
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
pdr: abc pdr
kind: smtbmc yices
bmc: abc bmc3
cover: smtbmc yices

[script]
queue: read_slang --no-implicit-memories -D FORMAL -D CHECK_QUEUE --top mxu_fv_seq -G ROWS=2 mxu_pkg.sv mxu_seq_queue.sv mxu_seq.sv mxu_fv_seq.sv
order: read_slang -D FORMAL -D CHECK_ORDER --top mxu_fv_seq -G ROWS=2 mxu_pkg.sv mxu_seq_queue.sv mxu_seq.sv mxu_fv_seq.sv
slots: read_slang -D FORMAL -D CHECK_SLOTS --top mxu_fv_seq -G ROWS=2 mxu_pkg.sv mxu_seq_queue.sv mxu_seq.sv mxu_fv_seq.sv
cover: read_slang -D FORMAL -D CHECK_COVER --top mxu_fv_seq -G ROWS=2 mxu_pkg.sv mxu_seq_queue.sv mxu_seq.sv mxu_fv_seq.sv
prep -top mxu_fv_seq

[files]
../../rtl/mxu_pkg.sv
../../rtl/mxu_seq_queue.sv
../../rtl/mxu_seq.sv
mxu_fv_seq.sv
