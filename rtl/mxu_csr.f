rtl/mxu_csr.sv
