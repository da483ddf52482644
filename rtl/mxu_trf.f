rtl/mxu_trf.sv
