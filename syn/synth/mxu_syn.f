rtl/mxu_pkg.sv
syn/synth/mxu_ram_1r1w.sv
syn/synth/mxu_clkgate.sv
rtl/mxu_seq_queue.sv
rtl/mxu_seq.sv
-f rtl/mxu_trf.f
-f rtl/mxu_ldst.f
-f rtl/mxu_dp.f
-f rtl/mxu_res.f
-f rtl/mxu_csr.f
rtl/mxu_top.sv
