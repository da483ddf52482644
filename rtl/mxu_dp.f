rtl/mxu_dp_pkg.sv
rtl/mxu_unpk.sv
rtl/mxu_fpal.sv
rtl/mxu_pe.sv
rtl/mxu_arr.sv
