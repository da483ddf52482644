rtl/mxu_pkg.sv
rtl/mxu_att_pkg.sv
dv/att_tb/mxu_att_spec_pkg.sv
rtl/mxu_ram_1r1w.sv
rtl/mxu_clkgate.sv
rtl/mxu_att_csa.sv
rtl/mxu_att_pv_lane.sv
rtl/mxu_att_pv.sv
dv/att_unit/pv/tb_att_pv.sv
