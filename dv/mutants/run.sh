#!/usr/bin/env bash
set -euo pipefail

out=$(realpath -m "${1:?build folder}")
shift
table=dv/mutants/mutants.tsv
parallel=${PARALLEL:-$((($(nproc) + 1) / 2))}
export TEST_TIMEOUT=${MUTANT_TIMEOUT:-600}
export JOBS=2
export out
mkdir -p "$out"

# ROWS
tail -n +2 "$table" >"$out/rows.tsv"
if (($# > 0)); then
  awk -F '\t' 'NR == FNR { want[$1]; next } $1 in want' <(printf '%s\n' "$@") "$out/rows.tsv" >"$out/rows.sel"
  mv "$out/rows.sel" "$out/rows.tsv"
fi
[[ -s $out/rows.tsv ]] || { echo "mutants: no rows selected"; exit 1; }

# The copy leaves out build products and history, so every mutant builds from clean.
copy_tree() {
  mkdir -p "$1"
  tar -C . --exclude=./build --exclude=./.git -cf - . | tar -C "$1" -xf -
}
export -f copy_tree

# BASELINE
# Every catching test must pass on the unmutated tree, or its kills mean nothing.
rm -rf "$out/baseline"
copy_tree "$out/baseline/tree"
(cd "$out/baseline/tree" && JOBS=$(nproc) bash dv/scripts/run_tests.sh "$out/baseline/build" \
  $(cut -f 6 "$out/rows.tsv" | sort -u)) || true

# MUTANTS
run_mutant() {
  local id file line old new test
  IFS=$'\t' read -r id file line old new test <<<"$1"
  local dir=$out/$id start verdict
  start=$(date +%s)
  rm -rf "$dir"
  copy_tree "$dir/tree"
  if [[ $(cat "$out/baseline/build/status/$test" 2>/dev/null) != PASS* ]]; then
    verdict="invalid, $test fails without the mutant"
  elif ! perl -e '
      my ($path, $line, $old, $new) = @ARGV;
      open(my $in, "<", $path) or exit 3;
      my @lines = <$in>;
      close($in);
      my @hits = grep { (my $text = $lines[$_]) =~ s/^\s+|\s+$//g; $text eq $old } 0 .. $#lines;
      exit 3 unless @hits;
      my ($best) = sort { abs($a + 1 - $line) <=> abs($b + 1 - $line) } @hits;
      $lines[$best] =~ s/^([ \t]*).*?([ \t]*\n?)$/$1$new$2/s;
      open(my $result, ">", $path) or exit 3;
      print $result @lines;
    ' "$dir/tree/$file" "$line" "$old" "$new"; then
    verdict="gone, line not found"
  else
    (cd "$dir/tree" && bash dv/scripts/run_tests.sh "$dir/build" "$test" >"$dir/run.log" 2>&1) || true
    case $(cat "$dir/build/status/$test") in
      PASS*) verdict=survived ;;
      FAIL*) verdict=killed ;;
      TIMEOUT*) verdict="timeout, not a kill" ;;
      BUILD*) verdict="does not build" ;;
      *) verdict="no verdict" ;;
    esac
  fi
  echo "$id $verdict ($test, $(($(date +%s) - start)) s)" >"$dir.verdict"
}
export -f run_mutant
rm -f "$out"/*.verdict
xargs -d '\n' -n 1 -P "$parallel" bash -c 'run_mutant "$1"' _ <"$out/rows.tsv"

# REPORT
killed=0
other=0
while IFS=$'\t' read -r id _; do
  report=$(cat "$out/$id.verdict")
  echo "$report"
  case $report in
    "$id killed"*) killed=$((killed + 1)) ;;
    *) other=$((other + 1)) ;;
  esac
done <"$out/rows.tsv"
echo "$killed killed, $other not killed"
((other == 0))
