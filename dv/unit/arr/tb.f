// Without these the per-cell logic is optimized across cells and emitted once per
// instance, which makes the full-size array too large to compile.
-fno-dfg
-fno-gate
-f rtl/mxu_dp.f
dv/unit/arr/mxu_dp_model_pkg.sv
dv/unit/arr/tb_arr.sv
