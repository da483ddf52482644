#!/usr/bin/env bash
set -euo pipefail

out=${1:?build folder}
shift
jobs=${JOBS:-$(nproc)}
limit=${TEST_TIMEOUT:-300}
# CXX_OPT (for example -O0) sets the C++ optimization of every build.
# BLOCK=att runs the attention engine's benches and tests instead of the MXU's.
block=${BLOCK:-mxu}
case $block in
  mxu)
    unit_root=dv/unit
    top_bench=dv/tb/tb_top.sv
    top_build="top tb_top -f rtl/mxu.f -f dv/tb/tb.f"
    known_list=dv/tests/known_issues.txt
    top_list=dv/tests/tests.list
    prefix=
    ;;
  att)
    unit_root=dv/att_unit
    top_bench=dv/att_tb/tb_att_top.sv
    top_build="top tb_att_top -f rtl/mxu_att.f -f dv/att_tb/tb.f"
    known_list=dv/att_tests/known_issues.txt
    top_list=dv/att_tests/tests.list
    prefix="att: "
    ;;
  *) echo "BLOCK must be mxu or att"; exit 1 ;;
esac
coverage=${COVERAGE:-0}
# STEPS=top makes the top-level build alone, and a later STEPS=run into the same folder
# takes that build. make ci builds the top-level bench this way ahead of the proofs.
steps=${STEPS:-all}

# A closing line can also come through the message of $fatal.
result_line='(^|: )RESULT: (PASS|FAIL)'
case $steps in
  all | top | run) ;;
  *) echo "STEPS must be top or run"; exit 1 ;;
esac
export out jobs limit result_line coverage steps
mkdir -p "$out/logs" "$out/status"
if [[ $steps == run ]]; then
  find "$out/status" -type f ! -name build_top -delete
else
  rm -f "$out"/status/* "$out/top_step"
fi
if ((coverage)) && [[ $steps != top ]]; then
  mkdir -p "$out/dat"
  rm -f "$out"/dat/*.dat
fi
: >"$out/builds.txt"
: >"$out/runs.txt"

# TEST TABLE
# builds.txt: build top file-lists...  runs.txt: test build seed plusargs...
for dir in "$unit_root"/*/; do
  [[ -d $dir ]] || continue
  unit=$(basename "$dir")
  # An engine bench names every file it needs in its own list.
  if [[ $block == att ]]; then
    echo "unit_$unit tb_att_$unit -f ${dir}tb.f" >>"$out/builds.txt"
    echo "tb_att_$unit unit_$unit 1" >>"$out/runs.txt"
    continue
  fi
  # A part of a unit (res_lane) takes the list of its unit (res).
  lists="-f rtl/mxu_common.f"
  part=$unit
  while [[ ! -f rtl/mxu_$part.f && $part == *_* ]]; do
    part=${part%_*}
  done
  [[ -f rtl/mxu_$part.f ]] && lists+=" -f rtl/mxu_$part.f"
  bench=${dir}tb_$unit.sv
  sized=0
  grep -qs 'parameter int ROWS' "$bench" && sized=1
  # UNIT_SIZE builds every bench that takes the array size at ROWS = COLS = UNIT_SIZE.
  size=
  ((sized)) && size=${UNIT_SIZE:+ -GROWS=$UNIT_SIZE -GCOLS=$UNIT_SIZE}
  grep -qs "$bench" "${dir}tb.f" && bench=
  echo "unit_$unit tb_$unit $lists$size -f ${dir}tb.f $bench" >>"$out/builds.txt"
  echo "tb_$unit unit_$unit 1" >>"$out/runs.txt"
  # Such a bench also runs at 2x2, the smallest array with a row pair.
  if ((sized)); then
    echo "unit_${unit}_2 tb_$unit $lists -GROWS=2 -GCOLS=2 -f ${dir}tb.f $bench" >>"$out/builds.txt"
    echo "tb_${unit}_2 unit_${unit}_2 1" >>"$out/runs.txt"
  fi
done

if [[ -f $top_bench ]]; then
  echo "$top_build" >>"$out/builds.txt"
  [[ -f $top_list ]] || { echo "missing $top_list"; exit 1; }
  grep -vE '^\s*(#|$)' "$top_list" | while read -r test seed plusargs; do
    echo "$test.$seed top $seed +TEST=$test +SEED=$seed $plusargs" >>"$out/runs.txt"
  done
else
  echo "top_level - 1" >>"$out/runs.txt"
fi

if (($# > 0)); then
  awk 'NR == FNR {want[$1]; next} $1 in want' <(printf '%s\n' "$@") "$out/runs.txt" >"$out/runs.sel"
  awk 'NR == FNR {want[$2]; next} $1 in want' "$out/runs.sel" "$out/builds.txt" >"$out/builds.sel"
  mv "$out/runs.sel" "$out/runs.txt"
  mv "$out/builds.sel" "$out/builds.txt"
fi
[[ -s $out/runs.txt ]] || { echo "no tests selected"; exit 1; }
[[ $(awk '{print $1}' "$out/runs.txt" | sort | uniq -d) == "" ]] || { echo "duplicate test names"; exit 1; }

# BUILD
build_one() {
  local name=$1 top=$2
  shift 2
  local missing
  for list in $(printf '%s\n' "$@" | grep '\.f$'); do
    [[ -f $list ]] || missing+=" $list"
  done
  if [[ -n ${missing:-} ]]; then
    echo "missing$missing" >"$out/logs/build_$name.log"
    echo 1 >"$out/status/build_$name"
    return 0
  fi
  # The run step takes the top-level build of the top step, and a failed one fails its runs.
  if [[ $steps == run && $name == top && -f $out/top_step && -f $out/status/build_top ]]; then
    return 0
  fi
  local rc=0 start=$SECONDS
  local flags=()
  ((coverage)) && flags=(--coverage-line --coverage-user)
  # Fast code at -O1, because -Os takes minutes on the largest functions of the top-level
  # bench. CXX_OPT comes later on the compiler line and wins.
  verilator --binary --timing --assert -Wno-fatal -O2 -MAKEFLAGS OPT_FAST=-O1 \
    ${CXX_OPT:+-CFLAGS "$CXX_OPT"} "${flags[@]}" --top-module "$top" "$@" \
    -Mdir "$out/$name" >"$out/logs/build_$name.log" 2>&1 || rc=$?
  echo "$rc" >"$out/status/build_$name"
  echo "built $name in $((SECONDS - start)) s, exit $rc"
}
export -f build_one

# RUN
run_one() {
  local test=$1 build=$2 seed=$3
  shift 3
  local log=$out/logs/$test.log status=$out/status/$test
  if [[ $build == - ]]; then
    echo "FAIL no testbench $top_bench" >"$status"
    return 0
  fi
  if [[ $(cat "$out/status/build_$build" 2>/dev/null) != 0 ]]; then
    echo "BUILD $(grep -m 1 -E '%Error|missing' "$out/logs/build_$build.log" 2>/dev/null)" >"$status"
    return 0
  fi
  local top
  top=$(awk -v b="$build" '$1 == b {print $2}' "$out/builds.txt")
  local rc=0 start=$SECONDS
  # One data file per run, so a later merge sees every run.
  ((coverage)) && set -- "$@" "+verilator+coverage+file+$out/dat/$test.dat"
  timeout "$limit" "$out/$build/V$top" +verilator+rand+reset+2 "+verilator+seed+$seed" "$@" \
    >"$log" 2>&1 </dev/null || rc=$?
  local results
  results=$(grep -cE "$result_line" "$log" || true)
  if ((rc == 124)); then
    echo "TIMEOUT after ${limit} s" >"$status"
  elif ((results != 1)); then
    echo "FAIL $results RESULT lines, exit $rc" >"$status"
  elif ((rc == 0)) && grep -qE '(^|: )RESULT: PASS' "$log"; then
    echo "PASS $((SECONDS - start)) s" >"$status"
  else
    echo "FAIL exit $rc, $(grep -E "$result_line" "$log")" >"$status"
  fi
}
export -f run_one

# SCHEDULE
# Every build and run is a target of one make file, so a run starts as soon as its own
# build is done. The top-level build goes first, because most runs wait for it. Under
# make -j all jobs, and the C++ compiles inside the builds, share the caller's job slots.
# The unit builds go one after another, so that they leave most slots to the top-level
# build, which most runs wait for.
awk '
  { gsub(/\$/, "$$") }
  FNR == NR {
    build[++count] = $1
    rule[$1] = sprintf("build_%s:%s\n\t+@bash -c '\''build_one $$1'\'' _ '\''%s'\''\n", $1,
      ($1 != "top" && last != "") ? " | build_" last : "", $0)
    if ($1 != "top") last = $1
    next
  }
  {
    runs = runs " run_" $1
    rules = rules sprintf("run_%s:%s\n\t@bash -c '\''run_one $$1'\'' _ '\''%s'\''\n", $1,
      ($2 in rule) ? " build_" $2 : "", $0)
  }
  END {
    first = ("top" in rule) ? " build_top" : ""
    order = first
    for (i = 1; i <= count; i++) if (build[i] != "top") order = order " build_" build[i]
    printf "all:%s%s\ntop:%s\n", order, runs, first
    for (i = 1; i <= count; i++) printf "%s", rule[build[i]]
    printf "%s", rules
  }' "$out/builds.txt" "$out/runs.txt" >"$out/tests.mk"
slots=(-j "$jobs")
[[ ${MAKEFLAGS:-} == *jobserver-auth=* ]] && slots=()
goal=all
[[ $steps == top ]] && goal=top
make -s -k "${slots[@]}" -f "$out/tests.mk" "$goal" || true
if [[ $steps == top ]]; then
  touch "$out/top_step"
  exit 0
fi

# REPORT
passed=0
failed=0
waived=0
: >"$out/dat_runs.txt"
: >"$out/dat_known.txt"
while read -r test build _; do
  verdict=$(cat "$out/status/$test" 2>/dev/null || echo "FAIL no verdict")
  reason=$(awk -v t="$test" '$1 == t || index(t, $1 ".") == 1 {$1 = ""; print substr($0, 2); exit}' "$known_list" 2>/dev/null || true)
  log=$out/logs/$test.log
  [[ $verdict == BUILD* ]] && log=$out/logs/build_$build.log
  [[ $verdict == PASS* || -z $reason ]] && echo "$test" >>"$out/dat_runs.txt"
  if [[ $verdict == PASS* ]]; then
    passed=$((passed + 1))
    echo "PASS   $test (${verdict#PASS })${reason:+, listed as a known issue}"
  elif [[ -n $reason ]]; then
    waived=$((waived + 1))
    echo "$test" >>"$out/dat_known.txt"
    echo "KNOWN  $test: $verdict (known issue: $reason)"
  else
    failed=$((failed + 1))
    echo "FAIL   $test: $verdict (log $log)"
  fi
done <"$out/runs.txt"

# COVERAGE
covered=0
if ((coverage)); then
  python3 dv/scripts/line_coverage.py "$out" "$out/dat_runs.txt" "$out/dat_known.txt" || covered=$?
  # Cover points live in the top-level testbench, so only its runs are read for them.
  top_dats=$(awk '$2 == "top" {print $1}' "$out/runs.txt" | grep -Fxf "$out/dat_runs.txt" |
    sed "s|^|$out/dat/|; s|$|.dat|" || true)
  if [[ -n $top_dats ]]; then
    python3 dv/scripts/cover_points.py $top_dats || covered=1
  elif grep -q ' top ' "$out/runs.txt"; then
    echo "cover points: no top-level data file"
    covered=1
  fi
fi

echo "$prefix$waived known-issue failures"
echo "$prefix$passed passed, $failed failed"
((failed == 0 && covered == 0))
