rtl/mxu_version_pkg.sv
rtl/mxu_csr.sv
