rtl/mxu_pkg.sv
rtl/mxu_att_pkg.sv
rtl/mxu_ram_1r1w.sv
rtl/mxu_clkgate.sv
rtl/mxu_trf_rot.sv
rtl/mxu_att_exp2.sv
rtl/mxu_att_cmd.sv
rtl/mxu_att_walk_rows.sv
rtl/mxu_att_walk.sv
rtl/mxu_att_mem.sv
rtl/mxu_att_kvb_buf.sv
rtl/mxu_att_kvb.sv
rtl/mxu_att_qk_pkg.sv
rtl/mxu_att_qk_cell.sv
rtl/mxu_att_qk_round.sv
rtl/mxu_att_qk.sv
rtl/mxu_att_smx.sv
rtl/mxu_att_csa.sv
rtl/mxu_att_pv_lane.sv
rtl/mxu_att_pv.sv
rtl/mxu_att_div.sv
rtl/mxu_att_out_lane.sv
rtl/mxu_att_out.sv
rtl/mxu_att_csr.sv
rtl/mxu_att_top.sv
