#!/usr/bin/env bash
set -uo pipefail

out=$(realpath -m "${1:?build folder}")
shift
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
# The long tasks come first, so that the short ones fill in behind them.
proofs=${*:-arr:drain_cover arr:drainfp0 arr:drainfp1 arr:drain0 arr:drain1 seq:cover arr:fp00 arr:fp01 arr:fp10 arr:fp11 arr:cell00 arr:cell01 arr:cell10 arr:cell11 seq:order_prove arr:pe_prove arr:csa_prove seq:slots_prove seq:queue_prove arr:idle arr:operands arr:controls arr:stage_cover arr:cover}
jobs=${FORMAL_JOBS:-$(nproc)}
limit=${FORMAL_TIMEOUT:-1200}
export here out limit
mkdir -p "$out"
rm -f "$out"/*.result

for tool in sby yosys yosys-abc yices-smt2 verilator; do
  command -v "$tool" >/dev/null || { echo "formal: missing tool $tool"; exit 1; }
done

# PROOFS
# A task passes only when sby exits 0, its log ends in DONE (PASS, rc=0) and its
# status file reads PASS. FAIL, ERROR, TIMEOUT, UNKNOWN, a crash or a missing
# file all fail. The outer time-out is a backstop to the option in each file.
prove_one() {
  local file=${1%%:*} task=${1#*:}
  local log=$out/${file}_$task.log dir=$out/${file}_$task
  local start=$SECONDS rc=0 result=FAIL method= depth frames
  rm -rf "$dir"
  (cd "$here" && timeout "$((limit + 60))" sby -f -d "$dir" "$file.sby" "$task") \
    >"$log" 2>&1 || rc=$?
  if ((rc == 0)) && grep -q 'DONE (PASS, rc=0)' "$log" &&
    [[ $(awk '{print $1; exit}' "$dir/status" 2>/dev/null) == PASS ]]; then
    result=PASS
  fi
  if grep -q 'successful proof by k-induction' "$log"; then
    method="k-induction, depth $(awk '$1 == "depth" {print $2; exit}' "$dir/config.sby")"
  elif grep -q 'engine_0 (abc pdr) returned PASS' "$log"; then
    method="PDR, unbounded"
  elif grep -q 'engine_0 (abc bmc3) returned PASS' "$log"; then
    # bmc3 can stop early on a resource limit and still report PASS.
    depth=$(awk '$1 == "depth" {print $2; exit}' "$dir/config.sby")
    frames=$(grep -o 'No output asserted in [0-9]* frames' "$log" | awk '{print $5}' | tail -n 1)
    ((${frames:-0} >= depth)) || result=FAIL
    method="BMC, depth $depth, ${frames:-no} frames checked"
  elif grep -q 'reached cover statement' "$log"; then
    method="cover, $(grep -c 'reached cover statement' "$log") reached"
  fi
  ((rc == 0)) || method="${method:+$method, }exit $rc"
  [[ $result == PASS ]] ||
    method="${method:+$method, }$(grep -o 'DONE ([A-Z]*' "$log" | tail -n 1 | cut -c7-)"
  echo "formal: $file $task $result $((SECONDS - start)) s (${method:-no result})" |
    tee "$out/${file}_$task.result"
}
export -f prove_one

# SIMULATION OF THE SAME HARNESSES
# The properties run again as concurrent assertions under random stimulus.
simulate_one() {
  local harness=$1 list
  local log=$out/sim_$harness.log result=FAIL start=$SECONDS
  case $harness in
    seq) list=rtl/mxu_seq.f ;;
    arr) list=rtl/mxu_dp.f ;;
  esac
  (
    cd "$root" &&
      verilator --binary --timing --assert -Wno-fatal --top-module "tb_fv_$harness" \
        -f rtl/mxu_common.f -f "$list" "dv/formal/mxu_fv_$harness.sv" \
        "dv/formal/tb_fv_$harness.sv" -Mdir "$out/sim_$harness" &&
      timeout "$limit" "$out/sim_$harness/Vtb_fv_$harness" +verilator+rand+reset+2 +verilator+seed+1
  ) >"$log" 2>&1
  if grep -q "^RESULT: PASS tb_fv_$harness" "$log" && ! grep -q 'RESULT: FAIL' "$log"; then
    result=PASS
  fi
  echo "formal: simulation tb_fv_$harness $result $((SECONDS - start)) s" |
    tee "$out/sim_$harness.result"
}
export -f simulate_one

run_item() {
  case $1 in
    sim:*) simulate_one "${1#sim:}" ;;
    *) prove_one "$1" ;;
  esac
}
export -f run_item

# Each item is a make target, started in list order. Every sby process, and every C++
# compile of the harness builds, holds one job slot, shared with the caller under make -j.
printf '%s\n' $proofs sim:arr sim:seq | awk -F : '
  { items = items " " $1 "_" $2
    rules = rules sprintf("%s_%s:\n\t+@bash -c '\''run_item %s'\''\n", $1, $2, $0) }
  END { printf "all:%s\n%s", items, rules }' >"$out/items.mk"
slots=(-j "$jobs")
[[ ${MAKEFLAGS:-} == *jobserver-auth=* ]] && slots=()
make -s -k "${slots[@]}" -f "$out/items.mk"

# SUMMARY
# Every task must have left its result line, so a task that died silently fails.
passed=0
failed=0
for item in sim:seq sim:arr $proofs; do
  case $item in
    sim:*) result_file=$out/sim_${item#sim:}.result ;;
    *) result_file=$out/${item%%:*}_${item#*:}.result ;;
  esac
  if grep -q ' PASS ' "$result_file" 2>/dev/null; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    [[ -f $result_file ]] || echo "formal: $item left no result"
  fi
done
echo "formal: $passed of $((passed + failed)) passed"
((failed == 0))
