#!/usr/bin/env bash
# Lists every input of one unit's layout with its SHA-256, run from the top of the tree.
set -euo pipefail

unit=$1
size=$2
root=$PWD

# UNIT INPUTS
# The unit's sources and hooks as its config names them, the constraints and the config.
variables=(VERILOG_FILES PDN_TCL MACRO_PLACEMENT_TCL POST_CTS_TCL PRE_IO_PLACEMENT_TCL
  POST_GLOBAL_PLACE_TCL PRE_FLOORPLAN_TCL POST_FLOORPLAN_TCL SDC_FILE)
printed=$(make -s -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/pnr/config.mk" MXU_UNIT="$unit" \
  MXU_SIZE="$size" "${variables[@]/#/print-}" 2>&1)
files=$(sed -n 's/^[A-Z_]*: //p' <<<"$printed" | tr ' ' '\n' | grep "^$root/" | sed "s|^$root/||")
if ! grep -qx "rtl/$unit.sv" <<<"$files"; then
  echo "digest: no sources for $unit in its config" >&2
  exit 1
fi
files+=$'\n'syn/pnr/config.mk$'\n'syn/pnr/signoff.tcl
for file in $(sort -u <<<"$files"); do
  echo "input $(sha256sum "$file" | cut -d ' ' -f 1) $file"
done

# LEAF
# A parent places the leaf's abstract, so it depends on every input of the leaf.
case $unit in
  mxu_arr) leaf=mxu_pe ;;
  mxu_res) leaf=mxu_res_lane ;;
  *) leaf="" ;;
esac
if [[ -n $leaf ]]; then
  echo "leaf $(bash "$0" "$leaf" "$size" | sha256sum | cut -d ' ' -f 1) $leaf"
fi

# FLOW
# The tool versions and the flow's own scripts and platform setup, not its cell libraries.
versions="$(openroad -version 2>&1 | head -n 1) $(yosys -V) $(slang --version)"
scripts=$(cd "$FLOW_HOME" && find Makefile scripts platforms/asap7 -maxdepth 1 -type f -print0 |
  sort -z | xargs -0 sha256sum | sha256sum | cut -d ' ' -f 1)
echo "flow $(sha256sum <<<"$versions" | cut -d ' ' -f 1) versions: $versions"
echo "flow $scripts scripts and platform setup"
