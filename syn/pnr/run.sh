#!/usr/bin/env bash
set -uo pipefail

out=$(realpath -m "$1")
shift
mkdir -p "$out"
jobs_max=${PNR_JOBS:-1}
flow_make() {
  make -C "$FLOW_HOME" DESIGN_CONFIG="$src/syn/pnr/config.mk" WORK_HOME="$work" \
    MXU_UNIT="$unit" MXU_SIZE="$size" MXU_MACRO_HOME="$out" MXU_CORES="${MXU_CORES:-4}" "$@"
}

is_leaf() {
  [[ $1 == mxu_pe || $1 == mxu_res_lane ]]
}

run_name() {
  if is_leaf "$1"; then
    echo "$1"
  else
    echo "${1}_$2"
  fi
}

leaf_of() {
  case $1 in
    mxu_arr) echo mxu_pe ;;
    mxu_res) echo mxu_res_lane ;;
  esac
}

digest_file() {
  sha256sum < "$1" 2>/dev/null | cut -d ' ' -f 1
}

# ONE UNIT
# Every run lays out its own copy of the sources, so later edits do not mix in. The run
# leaves its result in status: passed, failed, or partial for a run that PNR_STOP ends early.
# A leaf always runs to its end, because its parent needs the abstract.
run_unit() {
  local unit=$1 size=$2 name work src leaf placed
  name=$(run_name "$unit" "$size")
  work=$out/$name
  src=$work/src
  exec 9> "$out/$name.lock"
  if ! flock -n 9; then
    echo "pnr: $name is being laid out by another call into $out"
    return
  fi
  rm -rf "$work"
  mkdir -p "$src"
  cp -r rtl syn "$src/"
  git log -1 --format='%H' > "$work/snapshot.txt" 2>/dev/null || true
  git status --short rtl syn >> "$work/snapshot.txt" 2>/dev/null || true
  if ! (cd "$src" && bash syn/pnr/digest.sh "$unit" "$size") > "$work/inputs.txt"; then
    echo "pnr: $name has no input list"
    echo failed > "$work/status"
    return
  fi

  # The leaf abstract in the output folder must come from the leaf inputs of this copy.
  leaf=$(leaf_of "$unit")
  if [[ -n $leaf ]]; then
    placed=$(digest_file "$out/$leaf/inputs.txt")
    if [[ $(cat "$out/$leaf/status" 2>/dev/null) != passed ]] ||
      ! grep -qx "leaf $placed $leaf" "$work/inputs.txt"; then
      echo "pnr: $name needs a passed run of $leaf on the same leaf inputs"
      echo failed > "$work/status"
      return
    fi
  fi

  echo "pnr: $name started $(date '+%T')"
  if [[ -n ${PNR_STOP:-} ]] && ! is_leaf "$unit"; then
    # A partial run ends at global routing and reports the array's wires.
    if flow_make grt > "$work/flow.log" 2>&1 &&
      flow_make run RUN_SCRIPT="$src/syn/pnr/arr_report.tcl" RUN_LOG_NAME_STEM=5_arr_report \
        > "$work/report.log" 2>&1; then
      echo partial > "$work/status"
    else
      echo failed > "$work/status"
    fi
    echo "pnr: $name ended $(date '+%T'), $(cat "$work/status")"
    return
  fi
  if flow_make finish > "$work/flow.log" 2>&1 &&
    flow_make run RUN_SCRIPT="$src/syn/pnr/signoff.tcl" RUN_LOG_NAME_STEM=7_signoff \
      > "$work/signoff.log" 2>&1 &&
    { ! is_leaf "$unit" || flow_make generate_abstract > "$work/abstract.log" 2>&1; }; then
    echo "pnr: $name finished $(date '+%T')"
    echo passed > "$work/status"
    # The record is written as soon as the unit ends, so that a call cut short keeps it.
    python3 syn/pnr/report.py --record "$out" "$name" > "$work/record.md" ||
      echo "pnr: $name missed a criterion, no record"
    # Figures beside the record: the worst hold after each stage, and the array's paths.
    for stage in cts grt final; do
      flow_make run RUN_SCRIPT="$src/syn/pnr/stage_hold.tcl" RUN_LOG_NAME_STEM="8_hold_$stage" \
        HOLD_STAGE="$stage" >> "$work/hold.log" 2>&1 || echo "pnr: $name has no hold figure after $stage"
    done
    if [[ $unit == mxu_arr ]]; then
      for stage in grt final; do
        flow_make run RUN_SCRIPT="$src/syn/pnr/arr_report.tcl" RUN_LOG_NAME_STEM="8_arr_$stage" \
          ARR_REPORT_STAGE="$stage" >> "$work/report.log" 2>&1 &&
          cp "$work/reports/asap7/$name/base/5_arr_report.txt" "$work/arr_report_$stage.txt" &&
          cp "$work/reports/asap7/$name/base/5_arr_paths.txt" "$work/arr_paths_$stage.txt" ||
          echo "pnr: $name has no array report after $stage"
      done
    fi
  else
    echo "pnr: $name failed $(date '+%T'), see $work"
    echo failed > "$work/status"
  fi
}

# CURRENT RECORDS
# A unit whose record in syn/pnr/records passes report.py --check against the tree is not
# laid out again, unless PNR_STOP asks for a partial run. A parent that runs needs the
# abstract of a passed run of its leaf on the same inputs, so its leaf runs again when the
# output folder has none.
declare -A digest_of
declare -A run_of
for spec in "$@"; do
  unit=${spec%%:*}
  size=${spec#*:}
  name=$(run_name "$unit" "$size")
  if ! inputs=$(bash syn/pnr/digest.sh "$unit" "$size"); then
    echo "pnr: no input list for $name" >&2
    exit 2
  fi
  digest_of[$name]=$(sha256sum <<<"$inputs" | cut -d ' ' -f 1)
  run_of[$name]=1
  if [[ -z ${PNR_STOP:-} ]] &&
    python3 syn/pnr/report.py --check "$name" --inputs <(printf '%s\n' "$inputs") > /dev/null; then
    run_of[$name]=0
  fi
done
for spec in "$@"; do
  unit=${spec%%:*}
  name=$(run_name "$unit" "${spec#*:}")
  leaf=$(leaf_of "$unit")
  if [[ -n $leaf && ${run_of[$name]} == 1 && ${run_of[$leaf]:-} == 0 ]]; then
    if [[ $(cat "$out/$leaf/status" 2>/dev/null) != passed ||
      $(digest_file "$out/$leaf/inputs.txt") != "${digest_of[$leaf]}" ]]; then
      run_of[$leaf]=1
    fi
  fi
done

# UNITS
# Each argument is a unit with its array size, for example mxu_seq:4, and up to PNR_JOBS
# units run at once in the order given. A unit that places a leaf as a macro starts after
# the run of that leaf has ended. A leaf left out of the list is taken from its last run,
# which must have the leaf inputs of the tree.
declare -A pid_of
names=""
ran=""
for spec in "$@"; do
  unit=${spec%%:*}
  size=${spec#*:}
  name=$(run_name "$unit" "$size")
  names+=" $name"
  if [[ ${run_of[$name]} == 0 ]]; then
    echo "pnr: $name has a current record, not run"
    continue
  fi
  ran+=" $name"
  leaf=$(leaf_of "$unit")
  if [[ -n $leaf && -n ${pid_of[$leaf]:-} ]]; then
    wait "${pid_of[$leaf]}"
  fi
  while (($(jobs -rp | wc -l) >= jobs_max)); do
    wait -n
  done
  run_unit "$unit" "$size" &
  pid_of[$name]=$!
done
wait

# FIGURES
if [[ -n ${PNR_STOP:-} ]]; then
  status=0
  for name in $ran; do
    if is_leaf "$name"; then
      [[ $(cat "$out/$name/status" 2>/dev/null) == passed ]] || status=1
    else
      cat "$out/$name/reports/asap7/$name/base/5_arr_report.txt" 2>/dev/null || status=1
      [[ $(cat "$out/$name/status" 2>/dev/null) == partial ]] || status=1
    fi
  done
  exit $status
fi
# Every unit named must have a passing record with the tree's digest.
failed=""
for name in $ran; do
  if ! flock -n "$out/$name.lock" true; then
    echo "pnr: $name is still being laid out by another call"
    failed+=" $name"
    continue
  fi
  [[ $(cat "$out/$name/status" 2>/dev/null) == passed ]] || failed+=" $name"
done
[ -z "$failed" ] || echo "pnr: flow failed for$failed"
if [[ -n $ran ]]; then
  python3 syn/pnr/report.py "$out" $ran | tee "$out/runs.$$.md"
fi
python3 syn/pnr/report.py --check $names | tee "$out/report.$$.md"
exit "${PIPESTATUS[0]}"
