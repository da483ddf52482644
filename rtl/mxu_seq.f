rtl/mxu_seq.sv
