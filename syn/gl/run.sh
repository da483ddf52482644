#!/usr/bin/env bash
set -euo pipefail

out=$(realpath -m "$1")
size=${2:-4}
steps=${3-synth sim}
# BLOCK=att checks the attention engine at full size, and the size argument is then unused.
block=${BLOCK:-mxu}
sim_timeout=${GL_SIM_TIMEOUT:-3600}
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
cell_dir=$FLOW_HOME/platforms/asap7/verilog/stdcell
synth_timeout=${GL_SYNTH_TIMEOUT:-7200}

for step in $steps; do
  [[ $step =~ ^(rtl|synth|sim)$ ]] || { echo "gl: unknown step $step"; exit 1; }
done
mkdir -p "$out/lib"

# BLOCK SETTINGS
# The engine keeps its three repeated leaves as modules, which shortens synthesis and
# the netlist that Icarus reads.
if [[ $block == att ]]; then
  top=mxu_att_top
  bench=tb_att_gl
  rtl_files=(-f rtl/mxu_att.f dv/att_tb/mxu_att_spec_pkg.sv dv/att_tb/mxu_att_ref_model.sv)
  rtl_params=()
  sim_packages=(rtl/mxu_pkg.sv rtl/mxu_att_pkg.sv)
  sim_params=()
  macro_lib=fakeregfile_128x64
  mem_gb=${GL_MEM_GB:-12}
  sed -e 's|^rtl/mxu_ram_1r1w.sv$|syn/synth/mxu_ram_1r1w.sv|' \
    -e 's|^rtl/mxu_clkgate.sv$|syn/synth/mxu_clkgate.sv|' rtl/mxu_att.f > "$out/att_syn.f"
  export GL_TOP=$top GL_FILES=$out/att_syn.f GL_SIZE=""
  export GL_KEEP="mxu_att_qk_cell mxu_att_pv_lane mxu_att_out_lane"
else
  top=mxu_top
  bench=tb_gl
  rtl_files=(-f rtl/mxu.f)
  rtl_params=(-GROWS="$size")
  sim_packages=(rtl/mxu_pkg.sv)
  sim_params=(-P "tb_gl.ROWS=$size")
  macro_lib=fakeregfile_32x46
  mem_gb=${GL_MEM_GB:-0}
  export GL_SIZE=$size
fi
netlist=$out/${top}_gl.v

# RTL RUN
# Icarus cannot parse the RTL, so the same testbench runs on it in Verilator with the
# assertions on. It is a cross-check of the testbench and is not in the default steps.
if [[ " $steps " == *" rtl "* ]]; then
  rm -rf "$out/rtl"
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 -DGL_RTL \
    "${rtl_params[@]}" --top-module "$bench" -Mdir "$out/rtl" -o "$bench" \
    "${rtl_files[@]}" "dv/gl/$bench.sv" > "$out/rtl_build.log" 2>&1 \
    || { tail -n 20 "$out/rtl_build.log"; echo "gl: RTL build failed"; exit 1; }
  status=0
  timeout 600 "$out/rtl/$bench" +verilator+rand+reset+2 +verilator+seed+1 \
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
  rm -f "$netlist" "$out/${top}_gl.stat.txt"
  libs=""
  for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
    SIMPLE_RVT_SS_nldm_211120; do
    zcat "$lib_dir/asap7sc7p5t_$name.lib.gz" > "$out/lib/$name.lib"
    libs+=" $out/lib/$name.lib"
  done
  cp "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" "$out/lib/"
  libs+=" $out/lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"

  GL_OUT=$out/${top}_gl GL_LIBS=$libs GL_MACRO_LIBS=$lib_dir/$macro_lib.lib \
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
# A netlist with kept modules gives the totals of the whole tree after its own table.
stat=$out/${top}_gl.stat.txt
if grep -q 'design hierarchy' "$stat"; then
  sed -n '/design hierarchy/,$p' "$stat" | grep -m 2 -E 'cells$|Chip area'
else
  grep -m 2 -E 'cells$|Chip area' "$stat"
fi

# SIMULATION
# Icarus cannot parse the concurrent assertions of the behavioural RAM, so it is
# compiled with SYNTHESIS defined, which leaves them out.
if [[ " $steps " == *" sim "* ]]; then
  rm -f "$out/$bench.vvp" "$out/sim.log"

  # The engine's compile peaks near 10 GB, so the step stops unless GL_MEM_GB are free
  # rather than push other jobs on the machine out of memory.
  free_kb=$(awk '/^MemAvailable:/ {print $2}' /proc/meminfo)
  if [ "$free_kb" -lt $((mem_gb * 1024 * 1024)) ]; then
    echo "gl: $((free_kb / 1024 / 1024)) GB free, the compile needs $mem_gb GB (GL_MEM_GB)"
    exit 1
  fi

  /usr/bin/time -f "gl compile %e s %M KB" -o "$out/compile_time.txt" \
    iverilog -g2012 -DSYNTHESIS -s "$bench" "${sim_params[@]}" -o "$out/$bench.vvp" \
    "${sim_packages[@]}" rtl/mxu_ram_1r1w.sv "$netlist" \
    "$cell_dir"/*RVT*.v "$cell_dir/empty.v" "dv/gl/$bench.sv" \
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
    timeout "$sim_timeout" vvp -n "$out/$bench.vvp" > "$out/sim.log" 2>&1 || status=$?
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
