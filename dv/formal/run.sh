#!/usr/bin/env bash
set -uo pipefail

out=$(realpath -m "${1:?build folder}")
shift
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
proofs=${*:-seq:queue_prove seq:order_bmc seq:slots_bmc seq:cover arr:pe_prove arr:cell00 arr:cell01 arr:cell10 arr:cell11 arr:cover}
mkdir -p "$out"
status=0

# PROOFS
# A task passes only on PASS. FAIL, ERROR, TIMEOUT and UNKNOWN all fail.
for proof in $proofs; do
  file=${proof%%:*}
  task=${proof#*:}
  log=$out/${file}_$task.log
  start=$SECONDS
  (cd "$here" && sby -f "$file.sby" --prefix "$out/$file" "$task") >"$log" 2>&1
  if grep -q 'DONE (PASS' "$log"; then
    result=PASS
  else
    result=FAIL
    status=1
  fi
  echo "formal: $file $task $result $((SECONDS - start)) s"
done

# SIMULATION OF THE SAME HARNESSES
# The properties run again as concurrent assertions under random stimulus.
declare -A unit_list=([seq]=rtl/mxu_seq.f [arr]=rtl/mxu_dp.f)
for harness in seq arr; do
  log=$out/sim_$harness.log
  (
    cd "$root" &&
      verilator --binary --timing --assert -Wno-fatal -j 2 --top-module "tb_fv_$harness" \
        -f rtl/mxu_common.f -f "${unit_list[$harness]}" "dv/formal/mxu_fv_$harness.sv" \
        "dv/formal/tb_fv_$harness.sv" -Mdir "$out/sim_$harness" &&
      "$out/sim_$harness/Vtb_fv_$harness" +verilator+rand+reset+2 +verilator+seed+1
  ) >"$log" 2>&1
  if grep -q "RESULT: PASS tb_fv_$harness" "$log"; then
    result=PASS
  else
    result=FAIL
    status=1
  fi
  echo "formal: simulation tb_fv_$harness $result"
done

exit $status
