rtl/mxu_pkg.sv
rtl/mxu_ram_1r1w.sv
rtl/mxu_clkgate.sv
