dv/unit/res_lane/tb_res_lane.sv
