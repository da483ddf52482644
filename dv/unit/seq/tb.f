-f rtl/mxu_csr.f
dv/tb/mxu_spec_pkg.sv
dv/unit/seq/tb_seq.sv
