rtl/mxu_res_lane.sv
rtl/mxu_res_ctile.sv
rtl/mxu_res_half.sv
rtl/mxu_res.sv
