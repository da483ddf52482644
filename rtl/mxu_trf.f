rtl/mxu_trf_rot.sv
rtl/mxu_trf.sv
