rtl/mxu_res.sv
