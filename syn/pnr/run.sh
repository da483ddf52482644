#!/usr/bin/env bash
set -uo pipefail

out=$(realpath -m "$1")
shift
flow_make() {
  make -C "$FLOW_HOME" DESIGN_CONFIG="$src/syn/pnr/config.mk" WORK_HOME="$work" \
    MXU_UNIT="$unit" MXU_SIZE="$size" MXU_MACRO_HOME="$out" MXU_CORES="${MXU_CORES:-4}" "$@"
}

# UNITS
# Each argument is a unit with its array size, for example mxu_seq:4. A leaf must come
# before the unit that places it as a macro.
failed=""
names=""
for spec in "$@"; do
  unit=${spec%%:*}
  size=${spec#*:}
  case $unit in
    mxu_pe | mxu_res_lane) name=$unit ;;
    *) name=${unit}_$size ;;
  esac
  names+=" $name"
  work=$out/$name
  src=$work/src

  # SNAPSHOT
  # Every run lays out its own copy of the sources, so later edits do not mix in.
  rm -rf "$work"
  mkdir -p "$src"
  cp -r rtl syn "$src/"
  git log -1 --format='%H' > "$work/snapshot.txt" 2>/dev/null || true
  git status --short rtl syn >> "$work/snapshot.txt" 2>/dev/null || true

  echo "pnr: $name started $(date '+%T')"
  if flow_make finish > "$work/flow.log" 2>&1 &&
    flow_make run RUN_SCRIPT="$src/syn/pnr/signoff.tcl" RUN_LOG_NAME_STEM=7_signoff \
      > "$work/signoff.log" 2>&1 &&
    { [[ $unit != mxu_pe && $unit != mxu_res_lane ]] ||
      flow_make generate_abstract > "$work/abstract.log" 2>&1; }; then
    echo "pnr: $name finished $(date '+%T')"
  else
    echo "pnr: $name failed $(date '+%T'), see $work"
    failed+=" $name"
  fi
done

# FIGURES
[ -z "$failed" ] || echo "pnr: flow failed for$failed"
python3 "$(dirname "$0")/report.py" "$out" $names > "$out/report.md"
status=$?
cat "$out/report.md"
[ -z "$failed" ] && exit $status
exit 1
