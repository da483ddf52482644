rtl/mxu_pkg.sv
rtl/mxu_att_pkg.sv
rtl/mxu_att_csa.sv
rtl/mxu_att_div.sv
rtl/mxu_att_out_lane.sv
rtl/mxu_att_out.sv
dv/att_unit/out/tb_att_out.sv
