rtl/mxu_ldst.sv
