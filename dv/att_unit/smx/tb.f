rtl/mxu_pkg.sv
rtl/mxu_att_pkg.sv
rtl/mxu_att_exp2.sv
rtl/mxu_att_smx.sv
dv/att_unit/smx/tb_att_smx.sv
