rtl/mxu_pkg.sv
rtl/mxu_att_pkg.sv
dv/att_tb/mxu_att_spec_pkg.sv
rtl/mxu_att_cmd.sv
dv/att_unit/cmd/tb_att_cmd.sv
