-f rtl/mxu_csr.f
dv/unit/seq/tb_seq.sv
