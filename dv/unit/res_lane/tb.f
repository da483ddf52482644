dv/unit/res/mxu_res_vectors_pkg.sv
dv/unit/res_lane/tb_res_lane.sv
