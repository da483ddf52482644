dv/unit/res/mxu_res_vectors_pkg.sv
dv/unit/res/tb_res.sv
