dv/tb/mxu_spec_pkg.sv
dv/unit/ldst/tb_ldst.sv
