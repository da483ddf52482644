#!/usr/bin/env bash
# Lists every input of one unit's layout with its SHA-256, run from the top of the tree.
set -euo pipefail
export LC_ALL=C

unit=$1
size=$2
root=$PWD

fail() {
  echo "digest: $*" >&2
  exit 1
}

hash_of() {
  local sum
  sum=$(sha256sum "$1") || fail "cannot read $1"
  echo "${sum%% *}"
}

for tool in make slang sha256sum; do
  command -v "$tool" > /dev/null || fail "no $tool"
done

# OVERRIDES
# The config decides every setting of the flow, so a flow variable or a config knob set from
# the environment or the make command line would lay out something that the digest does not
# describe. Only the unit, the size, the thread count and the leaf folder may come from there.
# The flow's scripts also read some settings from the environment that its variable list does
# not name, so those are refused too, except the flow folder and its Python.
flow_variables=$(grep -E '^[A-Z][A-Z0-9_]+:$' "$FLOW_HOME/scripts/variables.yaml" | tr -d ':')
script_variables=$(cat "$FLOW_HOME"/scripts/*.tcl |
  grep -oE 'env\([A-Za-z_][A-Za-z0-9_]*\)|(env_var_exists_and_non_empty|env_var_equals|append_env_var [a-z_]+) [A-Z_][A-Z0-9_]*' |
  sed -E 's/env\((.*)\)/\1/; s/.* //')
for name in $(compgen -e) $(tr ' ' '\n' <<<"${MAKEFLAGS:-}" | sed -n 's/^\([A-Za-z_][A-Za-z0-9_]*\)=.*/\1/p'); do
  case $name in
    MXU_UNIT | MXU_SIZE | MXU_CORES | MXU_MACRO_HOME | NUM_CORES | FLOW_HOME | PYTHON_EXE) continue ;;
    MXU_*) fail "$name is set outside the config" ;;
  esac
  if grep -qx "$name" <<<"$flow_variables"$'\n'"$script_variables"; then
    fail "flow variable $name is set outside the config"
  fi
done

# UNIT INPUTS
# Every file of the tree that the config or a setting of the flow names: the unit's sources
# and include files, the makefiles that the config reads (its own settings file among them),
# the hooks and the constraints. A name that is not a file (a folder, or a default that the
# config leaves unset, such as the metrics rules) is no input, and neither are the run outputs
# under build/. A file of the flow itself is covered by the flow lines below.
mapfile -t names < <(echo "$flow_variables")
variables=(MAKEFILE_LIST MXU_UNIT_INCLUDES MXU_LEAVES "${names[@]}" OPENROAD_EXE YOSYS_EXE)
printed=$(env -u MAKEFLAGS make -s -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/pnr/config.mk" \
  MXU_UNIT="$unit" MXU_SIZE="$size" "${variables[@]/#/print-}" 2>&1) ||
  fail "the config of $unit does not load"
value() {
  sed -n "s/^$1: //p" <<<"$printed"
}
files="syn/pnr/signoff.tcl $(value MXU_UNIT_INCLUDES)"
for name in MAKEFILE_LIST "${names[@]}"; do
  for word in $(value "$name"); do
    case $word in
      "$root"/build/*) ;;
      "$root"/*) [[ -f $word ]] && files+=" ${word#"$root"/}" ;;
    esac
  done
done
# A hook outside the tree must be the flow's own.
for name in $(grep -E '_TCL$' <<<"$flow_variables") SDC_FILE; do
  for file in $(value "$name"); do
    case $file in
      "$root"/* | "$FLOW_HOME"/*) ;;
      *) fail "$file is neither in the tree nor in the flow" ;;
    esac
  done
done
grep -qx "rtl/$unit.sv" < <(tr ' ' '\n' <<<"$files") || fail "no sources for $unit in its config"
for file in $(tr ' ' '\n' <<<"$files" | sort -u); do
  echo "input $(hash_of "$file") $file"
done

# LEAF
# A parent places the leaf's abstract, so it depends on every input of the leaf.
leaf=$(value MXU_LEAVES)
if [[ -n $leaf ]]; then
  leaf_inputs=$(bash "$0" "$leaf" "$size") || fail "no input list for $leaf"
  leaf_digest=$(sha256sum <<<"$leaf_inputs")
  echo "leaf ${leaf_digest%% *} $leaf"
fi

# FLOW
# The flow's scripts, utilities and whole platform, and the tools that it runs. A tool that is
# a wrapper script is hashed with every program that the script names.
flow_files=$(cd "$FLOW_HOME" && find Makefile scripts util platforms/asap7 -type f -print0 |
  sort -z | xargs -0 sha256sum) || fail "cannot read the flow"
flow_digest=$(sha256sum <<<"$flow_files")
echo "flow ${flow_digest%% *} scripts, utilities and platform"
plugin=$(yosys-config --datdir)/plugins/slang.so
for tool in "$(value OPENROAD_EXE)" "$(value YOSYS_EXE)" "$plugin"; do
  program=$(readlink -f "$tool") || fail "no $tool"
  sums=$(hash_of "$program")
  if [[ $(head -c 2 "$program") == '#!' ]]; then
    for named in $(grep -oE '/[^ "]+' "$program" | sort -u); do
      [[ -f $named && -x $named ]] && sums+=" $(hash_of "$named")"
    done
  fi
  tool_digest=$(sha256sum <<<"$sums")
  echo "tool ${tool_digest%% *} $(basename "$tool")"
done
