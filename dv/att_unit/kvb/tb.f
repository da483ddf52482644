rtl/mxu_pkg.sv
rtl/mxu_att_pkg.sv
dv/att_tb/mxu_att_spec_pkg.sv
rtl/mxu_ram_1r1w.sv
rtl/mxu_trf_rot.sv
rtl/mxu_att_kvb_buf.sv
rtl/mxu_att_kvb.sv
dv/att_unit/kvb/tb_att_kvb.sv
