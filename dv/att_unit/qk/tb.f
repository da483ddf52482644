rtl/mxu_pkg.sv
rtl/mxu_att_pkg.sv
dv/att_tb/mxu_att_spec_pkg.sv
rtl/mxu_clkgate.sv
rtl/mxu_att_qk_pkg.sv
rtl/mxu_att_qk_cell.sv
rtl/mxu_att_qk_round.sv
rtl/mxu_att_qk.sv
dv/att_unit/qk/tb_att_qk.sv
