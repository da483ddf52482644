dv/tb/mxu_ref_model.sv
dv/unit/model/tb_model.sv
