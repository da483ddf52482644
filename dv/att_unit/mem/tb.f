rtl/mxu_pkg.sv
rtl/mxu_att_pkg.sv
rtl/mxu_att_mem.sv
dv/att_unit/mem/tb_att_mem.sv
