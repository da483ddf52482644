#!/usr/bin/env bash
set -uo pipefail

out=$(realpath -m "$1")
shift
mkdir -p "$out"
jobs_max=${PNR_JOBS:-1}
call=$$
flow_make() {
  make -C "$FLOW_HOME" DESIGN_CONFIG="$src/syn/pnr/config.mk" WORK_HOME="$work" \
    MXU_UNIT="$unit" MXU_SIZE="$size" MXU_MACRO_HOME="$out" MXU_CORES="${MXU_CORES:-4}" "$@"
}

# UNIT NAMES
# A unit is given with its array size, as mxu_seq:4, or alone for the engine's units, which
# take the config's default size.
size_of() {
  if [[ $1 == *:* ]]; then
    echo "${1#*:}"
  else
    echo 4
  fi
}

# The leaves and the engine's units are laid out at one size and named by the unit alone.
is_leaf() {
  [[ " mxu_pe mxu_res_lane mxu_att_qk_cell mxu_att_pv_lane mxu_att_out_lane " == *" $1 "* ]]
}

run_name() {
  if is_leaf "$1" || [[ $1 == mxu_att_* ]]; then
    echo "$1"
  else
    echo "${1}_$2"
  fi
}

leaf_of() {
  case $1 in
    mxu_arr) echo mxu_pe ;;
    mxu_res) echo mxu_res_lane ;;
    mxu_att_qk) echo mxu_att_qk_cell ;;
    mxu_att_pv) echo mxu_att_pv_lane ;;
    mxu_att_out) echo mxu_att_out_lane ;;
  esac
}

# MEMORY
# The peak of a run, in GB, is set by its detailed routing. The figures are the peaks seen
# in earlier runs, rounded up, and 4 GB for a unit below that. mxu_att_out ran out of memory
# past 20.6 GB on its earlier floorplan, and mxu_att_qk and mxu_att_pv are estimates, so each
# of those runs alone. Units start only
# while the sum of the runs in flight stays within PNR_MEMORY (the machine's memory less
# 3 GB by default), and a unit above that runs alone.
memory_of() {
  case $1 in
    mxu_arr_[0-9]*) echo 13 ;;
    mxu_res_[0-9]*) echo 12 ;;
    mxu_ldst_[0-9]*) echo 11 ;;
    mxu_trf_[0-9]*) echo 6 ;;
    mxu_att_qk) echo 22 ;;
    mxu_att_out) echo 21 ;;
    mxu_att_pv) echo 20 ;;
    mxu_att_smx) echo 19 ;;
    mxu_att_kvb) echo 13 ;;
    mxu_att_mem) echo 12 ;;
    mxu_att_walk) echo 8 ;;
    mxu_att_pv_lane) echo 7 ;;
    *) echo 4 ;;
  esac
}
memory_max=${PNR_MEMORY:-$(awk '/^MemTotal:/ { print int($2 / 1048576) - 3 }' /proc/meminfo)}
if ! [[ $memory_max =~ ^[0-9]+$ ]]; then
  echo "pnr: PNR_MEMORY must be a whole number of GB, not '$memory_max'" >&2
  exit 2
fi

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
    touch "$out/$name.refused.$call"
    return
  fi
  rm -rf "$work"
  mkdir -p "$src"
  echo "$call" > "$work/call"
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
    # The record is written as soon as the unit ends, so that a call cut short keeps it. A
    # unit that misses a criterion gets no record and fails.
    if python3 syn/pnr/report.py --record "$out" "$name" > "$work/record.md"; then
      echo passed > "$work/status"
    else
      echo "pnr: $name missed a criterion, no record"
      echo failed > "$work/status"
    fi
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

# INPUT LISTS
# Every unit named is laid out. A unit without an input list stops the call before any run.
listed=" ${*%%:*} "
for spec in "$@"; do
  unit=${spec%%:*}
  leaf=$(leaf_of "$unit")
  if [[ -n $leaf ]]; then
    before=" ${listed%% "$unit" *} "
    if [[ $listed == *" $leaf "* && $before != *" $leaf "* ]]; then
      echo "pnr: $leaf must come before $unit in the list" >&2
      exit 2
    fi
  fi
  if ! bash syn/pnr/digest.sh "$unit" "$(size_of "$spec")" > /dev/null; then
    echo "pnr: no input list for $(run_name "$unit" "$(size_of "$spec")")" >&2
    exit 2
  fi
done

# UNITS
# Up to PNR_JOBS units run at once in the order given, within the memory above. A unit that places a leaf
# as a macro starts after the run of that leaf has ended. A leaf left out of the list is
# taken from its last run, which must have the leaf inputs of the tree.
declare -A pid_of
declare -A memory_at
names=""
for spec in "$@"; do
  unit=${spec%%:*}
  size=$(size_of "$spec")
  name=$(run_name "$unit" "$size")
  names+=" $name"
  leaf=$(leaf_of "$unit")
  if [[ -n $leaf && -n ${pid_of[$leaf]:-} ]]; then
    wait "${pid_of[$leaf]}"
  fi
  need=$(memory_of "$name")
  while :; do
    # Only this call's own jobs count, because the id of a unit that ended can be reused.
    in_flight=0
    used=0
    running=" $(jobs -rp | tr '\n' ' ') "
    for pid in "${!memory_at[@]}"; do
      if [[ $running == *" $pid "* ]]; then
        in_flight=$((in_flight + 1))
        used=$((used + memory_at[$pid]))
      else
        unset "memory_at[$pid]"
      fi
    done
    if ((in_flight == 0 || (in_flight < jobs_max && used + need <= memory_max))); then
      break
    fi
    wait -n
  done
  run_unit "$unit" "$size" &
  pid_of[$name]=$!
  memory_at[$!]=$need
done
wait

# FIGURES
if [[ -n ${PNR_STOP:-} ]]; then
  status=0
  for name in $names; do
    if is_leaf "$name"; then
      [[ $(cat "$out/$name/status" 2>/dev/null) == passed ]] || status=1
    else
      cat "$out/$name/reports/asap7/$name/base/5_arr_report.txt" 2>/dev/null || status=1
      [[ $(cat "$out/$name/status" 2>/dev/null) == partial ]] || status=1
    fi
  done
  exit $status
fi
# Every unit named must have passed in this call and have a passing record with the tree's
# digest.
failed=""
for name in $names; do
  if [[ -e $out/$name.refused.$call ]] || ! flock -n "$out/$name.lock" true; then
    echo "pnr: $name was laid out by another call"
    rm -f "$out/$name.refused.$call"
    failed+=" $name"
    continue
  fi
  # A later call into the same folder may have laid the unit out again.
  if [[ $(cat "$out/$name/call" 2>/dev/null) != "$call" ]]; then
    echo "pnr: $name was laid out again by another call"
    failed+=" $name"
    continue
  fi
  [[ $(cat "$out/$name/status" 2>/dev/null) == passed ]] || failed+=" $name"
done
[ -z "$failed" ] || echo "pnr: flow failed or missed a criterion for$failed"
python3 syn/pnr/report.py "$out" $names | tee "$out/runs.$$.md"
status=${PIPESTATUS[0]}
python3 syn/pnr/report.py --check $names | tee "$out/report.$$.md"
((PIPESTATUS[0] == 0)) || status=1
[ -z "$failed" ] || status=1
exit "$status"
