#!/usr/bin/env bash
set -euo pipefail

out=$(realpath -m "$1")
size=${2:-4}
steps=${3-synth sim}
sim_timeout=${GL_SIM_TIMEOUT:-3600}
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
cell_dir=$FLOW_HOME/platforms/asap7/verilog/stdcell
synth_timeout=${GL_SYNTH_TIMEOUT:-7200}
netlist=$out/mxu_top_gl.v

for step in $steps; do
  [[ $step =~ ^(rtl|synth|sim)$ ]] || { echo "gl: unknown step $step"; exit 1; }
done
mkdir -p "$out/lib"

# RTL RUN
# Icarus cannot parse the RTL, so the same testbench runs on it in Verilator with the
# assertions on. It is a cross-check of the testbench and is not in the default steps.
if [[ " $steps " == *" rtl "* ]]; then
  rm -rf "$out/rtl"
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 -DGL_RTL \
    -GROWS="$size" --top-module tb_gl -Mdir "$out/rtl" -o tb_gl \
    -f rtl/mxu.f dv/gl/tb_gl.sv > "$out/rtl_build.log" 2>&1 \
    || { tail -n 20 "$out/rtl_build.log"; echo "gl: RTL build failed"; exit 1; }
  status=0
  timeout 600 "$out/rtl/tb_gl" +verilator+rand+reset+2 +verilator+seed+1 \
    > "$out/rtl_sim.log" 2>&1 || status=$?
  grep -E '^(gl:|ERROR|RESULT:)|Assertion failed' "$out/rtl_sim.log" || true
  if [ "$status" -ne 0 ] || [ "$(grep -c '^RESULT: PASS$' "$out/rtl_sim.log")" -ne 1 ]; then
    echo "gl: RTL run failed (exit $status)"
    exit 1
  fi
  [[ " $steps " == *" synth "* || " $steps " == *" sim "* ]] || exit 0
fi

# SYNTHESIS
# Slow corner, RVT, the same libraries as the full-size synthesis.
if [[ " $steps " == *" synth "* ]]; then
  rm -f "$netlist" "$out/mxu_top_gl.stat.txt"
  libs=""
  for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
    SIMPLE_RVT_SS_nldm_211120; do
    zcat "$lib_dir/asap7sc7p5t_$name.lib.gz" > "$out/lib/$name.lib"
    libs+=" $out/lib/$name.lib"
  done
  cp "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" "$out/lib/"
  libs+=" $out/lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"

  GL_SIZE=$size GL_OUT=$out/mxu_top_gl GL_LIBS=$libs \
    GL_MACRO_LIBS=$lib_dir/fakeregfile_32x46.lib \
    /usr/bin/time -f "gl synth %e s %M KB" -o "$out/synth_time.txt" \
    timeout "$synth_timeout" yosys -q -l "$out/synth.log" -c syn/gl/synth.tcl > /dev/null \
    || { tail -n 20 "$out/synth.log"; echo "gl: synthesis failed"; exit 1; }
  cat "$out/synth_time.txt"
fi

# NETLIST CHECKS
# The check starts from unknown state, so the netlist must carry no initial value.
[ -s "$netlist" ] || { echo "gl: no netlist at $netlist"; exit 1; }
if grep -nE '^\s*initial\b' "$netlist"; then
  echo "gl: the netlist holds initial values"
  exit 1
fi
grep -qE '^\s*mxu_ram_1r1w\b' "$netlist" || { echo "gl: no RAM wrapper left in the netlist"; exit 1; }
grep -m 2 -E 'cells$|Chip area' "$out/mxu_top_gl.stat.txt"

# SIMULATION
# Icarus cannot parse the concurrent assertions of the behavioural RAM, so it is
# compiled with SYNTHESIS defined, which leaves them out.
if [[ " $steps " == *" sim "* ]]; then
  rm -f "$out/tb_gl.vvp" "$out/sim.log"
  /usr/bin/time -f "gl compile %e s %M KB" -o "$out/compile_time.txt" \
    iverilog -g2012 -DSYNTHESIS -s tb_gl -P "tb_gl.ROWS=$size" -o "$out/tb_gl.vvp" \
    rtl/mxu_pkg.sv rtl/mxu_ram_1r1w.sv "$netlist" \
    "$cell_dir"/*RVT*.v "$cell_dir/empty.v" dv/gl/tb_gl.sv \
    > "$out/compile.log" 2>&1 \
    || { tail -n 20 "$out/compile.log"; echo "gl: compile failed"; exit 1; }
  cat "$out/compile_time.txt"

  # The flop models have three conditional timing paths that Icarus ignores, which is
  # harmless without delays. Any other message fails the run.
  if grep -v 'sorry: ifnone with an edge-sensitive path is not supported' "$out/compile.log"; then
    echo "gl: unexpected compiler messages"
    exit 1
  fi

  status=0
  /usr/bin/time -f "gl sim %e s %M KB" -o "$out/sim_time.txt" \
    timeout "$sim_timeout" vvp -n "$out/tb_gl.vvp" > "$out/sim.log" 2>&1 || status=$?
  cat "$out/sim_time.txt" 2>/dev/null || true
  grep -E '^(gl:|ERROR|RESULT:)' "$out/sim.log" || true
  if [ "$status" -eq 124 ]; then
    echo "gl: simulation timed out after $sim_timeout s"
    exit 1
  fi
  if [ "$status" -ne 0 ] || [ "$(grep -c '^RESULT: PASS$' "$out/sim.log")" -ne 1 ]; then
    echo "gl: simulation failed (exit $status)"
    exit 1
  fi
fi
