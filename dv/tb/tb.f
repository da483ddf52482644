// Keep Verilator from specializing the PE logic per instance, which makes the
// full-size array too large to compile.
-fno-dfg
-fno-gate
+incdir+dv/tb
dv/tb/mxu_ref_model.sv
dv/tb/mxu_tb_if.sv
dv/tb/mxu_tb_gate_if.sv
dv/tb/mxu_tb_reg_probe.sv
dv/tb/mxu_spec_pkg.sv
dv/tb/mxu_tb_pkg.sv
dv/tb/mxu_tb_cases_pkg.sv
dv/tb/mxu_tb_tests_pkg.sv
dv/tb/tests/mxu_fp_tests.sv
dv/tb/tests/mxu_csr_tests.sv
dv/tb/tests/mxu_replay_tests.sv
dv/tb/tests/mxu_order_tests.sv
dv/tb/tests/mxu_cover_tests.sv
dv/tb/tests/mxu_crand_tests.sv
dv/tb/tests/mxu_drain_tests.sv
dv/tb/tests/mxu_meet_tests.sv
dv/tb/tests/mxu_corner_tests.sv
dv/tb/tests/mxu_reset_tests.sv
dv/tb/tests/mxu_num_tests.sv
dv/tb/tests/mxu_review_tests.sv
dv/tb/tests/mxu_hazard_tests.sv
dv/tb/tests/mxu_meet_port_tests.sv
dv/tb/tests/mxu_scan_tests.sv
dv/tb/tests/mxu_lsu_edge_tests.sv
dv/tb/tests/mxu_csr_map_tests.sv
dv/tb/tests/mxu_idle_tests.sv
dv/tb/tb_top.sv
