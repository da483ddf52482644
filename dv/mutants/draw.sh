#!/usr/bin/env bash
set -euo pipefail

operators=dv/mutants/operators.txt
top_test=${1:-}
# BLOCK=att draws the attention engine's rows into a table of their own.
block=${BLOCK:-mxu}
table=dv/mutants/mutants.tsv
[[ $block == att ]] && table=dv/mutants/att_mutants.tsv

# QUOTAS
# Rows per unit and class. The first draw took 15 control and 15 datapath rows. In trf,
# res and arr a line counts as control when it names a control signal. A unit with no
# file list is one file (arr), whose rows come on top of those of the unit that holds it,
# so its quota only adds rows. A quota drops with each row that leaves the table, so that
# a later draw does not take the line again (arr control was 2 until m33 failed to build).
# The arr quotas then rose by two each for a draw held to the register lines of mxu_arr.
# m32 left when the scan enable replaced its constant. arr control then rose by four, and
# pe was added, for a draw held to the register lines that no row reached. A fourth field
# names the catching test when the unit's own bench cannot reach the lines (tb_fpal ties
# the scan enable of mxu_pe low).
quotas="seq control 6
ldst control 5
csr control 2
trf control 1
res control 1
dp datapath 10
res datapath 4
trf datapath 1
arr control 6
arr datapath 3
pe control 1 tb_arr"
control_words='valid|ready|busy|state|count|ptr|addr|_en\b|enable|step|ctl|drain|zero|sel|tag|start|last|chain|wr_|rd_'

# The engine's draw takes 15 control and 15 datapath rows. cmd, walk, mem and csr are
# control units. In the other units a line counts as control when it names a control signal.
if [[ $block == att ]]; then
  quotas="att_cmd control 4
att_walk control 4
att_mem control 4
att_csr control 1
att_kvb control 2
att_qk datapath 4
att_smx datapath 4
att_pv datapath 4
att_out datapath 3"
fi

# DRAW_LINES (file:first-last, several separated by blanks) holds a draw to those line
# ranges, for lines that the open draws never reached.
range=${DRAW_LINES:-}

[[ -f $table ]] || printf 'id\tfile\tline\told\tnew\ttest\n' >"$table"
mapfile -t op_names < <(cut -f 1 "$operators")
mapfile -t op_exprs < <(cut -f 2 "$operators")

random_bytes() {
  openssl enc -aes-256-ctr -pass "pass:$1" -nosalt </dev/zero 2>/dev/null
}

line_class() {
  local unit=$1 text=$2
  case $unit in
    seq | ldst | csr | att_cmd | att_walk | att_mem | att_csr) echo control ;;
    dp) echo datapath ;;
    *) grep -qE "$control_words" <<<"$text" && echo control || echo datapath ;;
  esac
}

# ELIGIBLE LINES
# Statements only, with assertions, reset branches, loop headers and declarations left out.
eligible() {
  awk -v file="$1" '
    /`ifndef SYNTHESIS/ { skip = 1 }
    skip { if ($0 ~ /`endif/) skip = 0; next }
    {
      text = $0
      sub(/^[ \t]+/, "", text)
      sub(/[ \t]+$/, "", text)
    }
    text == "" || text ~ /^(\/\/|for )/ || text ~ /rst_n|assert|assume|cover/ { next }
    text ~ /^(input|output|inout|logic|wire|reg|bit|int|integer|genvar|parameter|localparam|typedef|import|module|endmodule|function|endfunction|package|endpackage|`)/ { next }
    text ~ /^[A-Za-z_][A-Za-z0-9_:]*( *\[[^]]*\])* +[A-Za-z_][A-Za-z0-9_]*( *\[[^]]*\])* *[;,]( *\/\/.*)?$/ { next }
    { print file "\t" FNR "\t" text }
  ' "$1"
}

in_range() {
  if [[ -z $range ]]; then
    cat
    return
  fi
  awk -F '\t' -v ranges="$range" '
    BEGIN {
      count = split(ranges, list, " ")
      for (i = 1; i <= count; i++) {
        split(list[i], part, ":")
        split(part[2], bound, "-")
        file[i] = part[1]
        first[i] = bound[1] + 0
        last[i] = bound[2] + 0
      }
    }
    {
      for (i = 1; i <= count; i++) {
        if ($1 == file[i] && $2 >= first[i] && $2 <= last[i]) {
          print
          next
        }
      }
    }
  '
}

# Applies one operator to the code part of a line, never to its trailing comment.
mutate() {
  EXPR=$1 perl -e '
    my $line = shift;
    my ($code, $note) = $line =~ m{^(.*?)(\s*//.*)?$};
    $_ = $code;
    eval $ENV{EXPR};
    print $_ . ($note // "");
  ' "$2"
}

# The catching test is the unit test that instantiates the module, or failing that
# one of its parents, and the given top-level test for what no unit test reaches.
instantiates() {
  grep -lE "^\s*$1\s+(#|[a-z_][a-z0-9_]*\s*\()" "${@:2}" 2>/dev/null || true
}

catching_test() {
  local module
  module=$(basename "$1" .sv)
  if [[ -d dv/unit/${module#mxu_} ]]; then
    echo "tb_${module#mxu_}"
    return
  fi
  if [[ -d dv/att_unit/${module#mxu_att_} ]]; then
    echo "tb_${module#mxu_}"
    return
  fi
  local bench
  bench=$(instantiates "$module" dv/unit/*/tb_*.sv dv/att_unit/*/tb_*.sv | head -n 1)
  if [[ -n $bench ]]; then
    basename "$bench" .sv
    return
  fi
  local parent
  for parent in $(instantiates "$module" rtl/*.sv); do
    [[ $parent == "$1" ]] && continue
    catching_test "$parent"
    return
  done
  echo "$top_test"
}

# Lines starting with # are notes, not rows.
rows() {
  grep -v '^#' "$table" | tail -n +2
}

drawn() {
  awk -F '\t' -v file="$1" -v text="$2" '$2 == file && $4 == text { found = 1 } END { exit !found }' "$table"
}

next_id=$(($(rows | cut -f 1 | tr -d m | sort -n | tail -n 1 | sed 's/^0*//') + 1))

while read -r unit class want test; do
  files=("rtl/mxu_$unit.sv")
  [[ -f rtl/mxu_$unit.f ]] && mapfile -t files < <(grep -v '_pkg\.sv$' "rtl/mxu_$unit.f")
  # An engine unit is its own file and the files of its parts (mxu_att_qk_cell.sv).
  [[ $block == att ]] && mapfile -t files < <(ls "rtl/mxu_$unit.sv" rtl/mxu_"$unit"_*.sv 2>/dev/null | grep -v '_pkg\.sv$')
  ready=1
  for file in "${files[@]}"; do
    [[ -f $file && -n $(catching_test "$file") ]] || ready=0
  done
  if ((!ready)); then
    echo "draw: $unit skipped, its files or its test are not written yet"
    continue
  fi

  have=0
  while IFS=$'\t' read -r _ file _ old _; do
    if grep -qxF "$file" <(printf '%s\n' "${files[@]}") && [[ $(line_class "$unit" "$old") == "$class" ]]; then
      have=$((have + 1))
    fi
  done < <(rows)

  while IFS=$'\t' read -r file line text; do
    ((have < want)) || break
    [[ $(line_class "$unit" "$text") == "$class" ]] || continue
    drawn "$file" "$text" && continue
    for ((try = 0; try < ${#op_names[@]}; try++)); do
      op=$(((next_id + try) % ${#op_names[@]}))
      new=$(mutate "${op_exprs[op]}" "$text")
      [[ $new != "$text" ]] || continue
      printf 'm%02d\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$file" "$line" "$text" "$new" \
        "${test:-$(catching_test "$file")}" >>"$table"
      echo "draw: m$(printf %02d "$next_id") $unit $class ${op_names[op]} $file:$line"
      next_id=$((next_id + 1))
      have=$((have + 1))
      break
    done
  done < <(for file in "${files[@]}"; do eligible "$file"; done | in_range |
    shuf --random-source=<(random_bytes "$unit-$class"))
done <<<"$quotas"
