rtl/mxu_pkg.sv
rtl/mxu_att_pkg.sv
dv/att_tb/mxu_att_spec_pkg.sv
rtl/mxu_att_walk_rows.sv
rtl/mxu_att_walk.sv
dv/att_unit/walk/tb_att_walk.sv
