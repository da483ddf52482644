rtl/mxu_pkg.sv
rtl/mxu_att_pkg.sv
dv/att_tb/mxu_att_spec_pkg.sv
rtl/mxu_att_csr.sv
dv/att_unit/csr/att_regs_dpi.c
dv/att_unit/csr/tb_att_csr.sv
