+incdir+dv/att_tb
dv/att_tb/mxu_att_spec_pkg.sv
dv/att_tb/mxu_att_ref_model.sv
dv/att_tb/mxu_att_tb_pkg.sv
dv/att_tb/tb_att_top.sv
