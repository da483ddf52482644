#!/usr/bin/env bash
set -euo pipefail

out=$(realpath -m "${1:?build folder}")
shift
# BLOCK=att runs the attention engine's table against its benches and tests.
block=${BLOCK:-mxu}
export BLOCK=$block
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
prefix=
if [[ $block == att ]]; then
  table=dv/mutants/att_mutants.tsv
  waivers=dv/mutants/att_waivers.tsv
  prefix="att "
fi
parallel=${PARALLEL:-$(nproc)}
limit=${MUTANT_TIMEOUT:-480}
export UNIT_SIZE=${MUTANT_SIZE:-4}
export TEST_TIMEOUT=${MUTANT_TEST_TIMEOUT:-120}
# An unoptimized C++ build takes well under half the compile time, and no run is long.
export CXX_OPT=${MUTANT_CXX_OPT:--O0}
export out limit
start=$SECONDS
rm -rf "$out"
mkdir -p "$out"

# ROWS
# Lines starting with # are notes.
grep -v '^#' "$table" | tail -n +2 >"$out/rows.tsv"
if (($# > 0)); then
  awk -F '\t' 'NR == FNR { want[$1]; next } $1 in want' <(printf '%s\n' "$@") "$out/rows.tsv" >"$out/rows.sel"
  mv "$out/rows.sel" "$out/rows.tsv"
fi
[[ -s $out/rows.tsv ]] || { echo "mutants: no rows selected"; exit 1; }

# WAIVERS
# At most two, each with a reason and an equivalence proof that is rerun every time.
tail -n +2 "$waivers" >"$out/waivers.tsv"
(($(wc -l <"$out/waivers.tsv") <= 2)) || { echo "mutants: more than two waivers"; exit 1; }
while IFS=$'\t' read -r id proof reason; do
  cut -f 1 "$table" | grep -qx "$id" || { echo "mutants: waiver $id is not in the table"; exit 1; }
  [[ -f $proof && -n $reason ]] || { echo "mutants: waiver $id needs a proof and a reason"; exit 1; }
done <"$out/waivers.tsv"

# TREES
# The copies leave out build products and history, so every build starts from sources.
mkdir -p "$out/gold"
tar -C . --exclude=./build --exclude=./.git -cf - . | tar -C "$out/gold" -xf -

while IFS=$'\t' read -r id file line old new test; do
  mkdir -p "$out/$id"
  cp -a "$out/gold" "$out/$id/tree"
  # Replace the line whose trimmed text is the old text, with runs of blanks taken as one
  # (Verible aligns assignments), the nearest one to the drawn line if there are several,
  # and keep its indentation.
  applied=$(perl -e '
      my ($path, $line, $old, $new) = @ARGV;
      open(my $in, "<", $path) or exit 0;
      my @lines = <$in>;
      close($in);
      (my $want = $old) =~ s/\s+/ /g;
      my @hits = grep { (my $text = $lines[$_]) =~ s/^\s+|\s+$//g; $text =~ s/\s+/ /g; $text eq $want } 0 .. $#lines;
      exit 0 unless @hits;
      my ($best) = sort { abs($a + 1 - $line) <=> abs($b + 1 - $line) } @hits;
      $lines[$best] =~ s/^([ \t]*).*?([ \t]*\n?)$/$1$new$2/s;
      open(my $result, ">", $path) or exit 0;
      print $result @lines;
      print STDOUT $best + 1;
    ' "$out/$id/tree/$file" "$line" "$old" "$new")
  changed=$(diff "$out/gold/$file" "$out/$id/tree/$file" | grep -c '^>' || true)
  if [[ -z $applied || $changed != 1 ]]; then
    echo "gone|line not found in $file" >"$out/$id/verdict"
  else
    echo "$file:$applied" >"$out/$id/applied"
  fi
done <"$out/rows.tsv"

# JOBS
# Every job has a wall-clock limit, and running into it is never a kill.
run_job() {
  local kind=$1 id=$2 arg=$3 dir tree rc=0
  case $kind in
    baseline | mutant)
      if [[ $kind == baseline ]]; then
        dir=$out/baseline/$id
        tree=$out/gold
      else
        dir=$out/$id/build
        tree=$out/$id/tree
      fi
      mkdir -p "$dir/status"
      (cd "$tree" && timeout -k 10 "$limit" bash dv/scripts/run_tests.sh "$dir" "$arg") \
        >"$dir/run.log" 2>&1 || rc=$?
      ((rc != 124)) || echo "TIMEOUT after $limit s" >"$dir/status/$arg"
      ;;
    proof)
      dir=$out/$id/proof
      mkdir -p "$dir"
      ln -sfn "$out/gold" "$dir/gold"
      ln -sfn "$out/$id/tree" "$dir/gate"
      (cd "$dir" && timeout -k 10 "$limit" yosys -q -l proof.log -s "$out/gold/$arg") \
        >"$dir/yosys.out" 2>&1 || rc=$?
      echo "$rc" >"$dir/rc"
      ;;
  esac
  echo "$kind $id done in $SECONDS s, exit $rc"
}
export -f run_job

# The jobs of a list are make targets, started in list order. They and the builds inside
# them share PARALLEL job slots, or the caller's under make -j. Under make -j at most two
# jobs are in flight, so that the mutant builds leave most slots to the top-level build and
# the proofs, which are the longest chain of make ci.
slots=(-j "$parallel")
width=0
if [[ ${MAKEFLAGS:-} == *jobserver-auth=* ]]; then
  slots=()
  width=2
fi
run_jobs() {
  awk -v width="$width" '
    { names = names " job" NR
      after = (width > 0 && NR > width) ? sprintf(" | job%d", NR - width) : ""
      rules = rules sprintf("job%d:%s\n\t+@bash -c '\''run_job $$1'\'' _ '\''%s'\''\n", NR, after, $0) }
    END { printf "all:%s\n%s", names, rules }' "$1" >"${1%.jobs}.mk"
  make -s -k "${slots[@]}" -f "${1%.jobs}.mk" >>"$out/jobs.log" || true
}

# BASELINE
# Every catching test must pass on the unmutated tree, or its kills mean nothing.
cut -f 6 "$out/rows.tsv" | sort -u | awk '{ print "baseline " $1 " " $1 }' >"$out/baseline.jobs"
run_jobs "$out/baseline.jobs"

# MUTANTS
# Each mutant builds its own copy. The longest builds go first to shorten the tail.
build_time() {
  sed -n 's/^built .* in \([0-9]*\) s.*/\1/p' "$out/baseline/$1/run.log" 2>/dev/null | head -n 1
}
while IFS=$'\t' read -r id _ _ _ _ test; do
  [[ -f $out/$id/applied ]] || continue
  [[ $(cat "$out/baseline/$test/status/$test" 2>/dev/null) == PASS* ]] || continue
  echo "$(build_time "$test") mutant $id $test"
done <"$out/rows.tsv" | sort -k 1,1nr | cut -d ' ' -f 2- >"$out/mutant.jobs"
while IFS=$'\t' read -r id proof _; do
  if [[ -f $out/$id/applied ]]; then
    echo "proof $id $proof"
  fi
done < <(awk -F '\t' 'NR == FNR { want[$1]; next } $1 in want' "$out/rows.tsv" "$out/waivers.tsv") \
  >>"$out/mutant.jobs"
run_jobs "$out/mutant.jobs"

# VERDICTS
status_of() {
  local text
  text=$(cat "$1" 2>/dev/null || true)
  echo "${text:-no status}"
}

# A run that stops with no result line was stopped by an RTL assertion or a crash.
kill_reason() {
  local log=$out/$1/build/logs/$2.log line
  line=$(grep -m 1 -E '(^|: )RESULT: FAIL' "$log" 2>/dev/null || true)
  [[ -n $line ]] || line=$(grep -m 1 -oE 'Assertion failed in [^:]+' "$log" 2>/dev/null || true)
  echo "${line:-$3}" | sed -E 's/^.*RESULT: FAIL [a-z_]+ //; s/^Assertion failed in [a-z_]+\./assertion /'
}

killed=0
survived=0
waived=0
undecided=0
while IFS=$'\t' read -r id file _ _ _ test; do
  proof=$(awk -F '\t' -v id="$id" '$1 == id { print $2 }' "$out/waivers.tsv")
  if [[ -f $out/$id/verdict ]]; then
    verdict=$(cat "$out/$id/verdict")
  else
    base=$(status_of "$out/baseline/$test/status/$test")
    result=$(status_of "$out/$id/build/status/$test")
    case $base in
      PASS*)
        case $result in
          PASS*) verdict="survived|$test passes" ;;
          FAIL*) verdict="killed|$test, $(kill_reason "$id" "$test" "$result")" ;;
          TIMEOUT*) verdict="no verdict|$test timed out, which is no kill" ;;
          BUILD*) verdict="no verdict|does not build, ${result#BUILD }" ;;
          *) verdict="no verdict|$test $result" ;;
        esac
        ;;
      *) verdict="no verdict|$test fails without the mutant, $base" ;;
    esac
  fi

  # A waiver holds only while its proof passes, and a failing proof fails the run.
  if [[ -n $proof ]]; then
    rc=$(cat "$out/$id/proof/rc" 2>/dev/null || echo "not run")
    if [[ $rc != 0 ]]; then
      [[ $verdict == survived* ]] || verdict="no verdict|${verdict#*|}"
      verdict="$verdict, and its equivalence proof fails ($rc)"
    elif [[ $verdict == survived* ]]; then
      verdict="waived|${verdict#*|}, proved equivalent by $proof"
    fi
  fi

  case $verdict in
    killed*) killed=$((killed + 1)) ;;
    survived*) survived=$((survived + 1)) ;;
    waived*) waived=$((waived + 1)) ;;
    *) undecided=$((undecided + 1)) ;;
  esac
  where=$(cat "$out/$id/applied" 2>/dev/null || echo "$file")
  printf '%-4s %-10s %s (%s)\n' "$id" "${verdict%%|*}" "${verdict#*|}" "$where"
done <"$out/rows.tsv"

# The engine's benches take no array size.
size_text="ROWS = COLS = $UNIT_SIZE, "
[[ $block == att ]] && size_text=
echo "${prefix}mutants: ${size_text}C++ $CXX_OPT, ${slots[1]:-shared} job slots, $((SECONDS - start)) s"
echo "$prefix$killed killed, $survived survived, $waived waived, $undecided without a verdict"
((survived == 0 && undecided == 0))
