rtl/mxu_pkg.sv
rtl/mxu_att_pkg.sv
dv/att_tb/mxu_att_spec_pkg.sv
rtl/mxu_att_mem.sv
dv/att_unit/mem/tb_att_mem.sv
