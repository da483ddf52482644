rtl/mxu_version_pkg.sv
dv/tb/mxu_ref_model.sv
dv/tb/mxu_tb_cases_pkg.sv
dv/unit/model/tb_model.sv
