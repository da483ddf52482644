-f rtl/mxu_dp.f
dv/unit/arr/mxu_dp_model_pkg.sv
dv/unit/fpal/tb_fpal.sv
