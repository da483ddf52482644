#!/usr/bin/env bash
set -euo pipefail

# Arguments: build folder, output file.
out=$(realpath -m "${1:-build/gl/gen_att_gl}")
file=${2:-dv/gl/att_gl_case.txt}
seed=${GL_SEED:-7}

mkdir -p "$out"
verilator --binary -j 2 -Wno-fatal -Wno-lint -Wno-style --top-module gen_att_gl \
  -Mdir "$out" -o gen_att_gl +incdir+dv/att_tb \
  rtl/mxu_pkg.sv rtl/mxu_att_pkg.sv dv/att_tb/mxu_att_spec_pkg.sv \
  dv/att_tb/mxu_att_ref_model.sv dv/gl/gen_att_gl.sv > "$out/build.log" 2>&1 \
  || { tail -n 20 "$out/build.log"; echo "gen_att_gl: build failed"; exit 1; }
"$out/gen_att_gl" +verilator+seed+"$seed" +out="$file"
