dv/unit/res/tb_res.sv
