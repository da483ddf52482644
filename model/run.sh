#!/bin/sh
set -u
here=$(cd "$(dirname "$0")" && pwd)
out=${1:-build/model}
mkdir -p "$out"
status=0

check() {
  name=$1
  source=$2
  expect=$3
  rumur --quiet --threads 2 --output "$out/$name.c" "$source" &&
    cc -std=gnu11 -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread || {
    echo "FAIL $name (does not build)"
    status=1
    return
  }
  start=$(date +%s)
  timeout 300 "$out/$name" >"$out/$name.log" 2>&1
  rc=$?
  took=$(($(date +%s) - start))
  states=$(grep -Eo '[0-9]+ states' "$out/$name.log" | tail -1)
  if [ $rc -eq 124 ]; then
    echo "FAIL $name (past five minutes)"
    status=1
  elif [ "$expect" = pass ] && grep -q 'No error found' "$out/$name.log"; then
    echo "PASS $name ($states, ${took}s)"
  elif [ "$expect" = fail ] && grep -q 'error(s) found' "$out/$name.log"; then
    echo "PASS $name counterexample: $(grep -E 'failed|deadlock' "$out/$name.log" | head -1 | sed 's/^[[:space:]]*//')"
  else
    echo "FAIL $name (see $out/$name.log)"
    status=1
  fi
}

for model in mxu_mem_msgs mxu_seq_ldst mxu_att_mem_msgs; do
  check "$model" "$here/$model.m" pass

  # each rejected rule must give a counterexample
  for alt in $(sed -n 's/^  \(ALT_[A-Z_]*\): 0;.*/\1/p' "$here/$model.m"); do
    sed "s/^  $alt: 0;/  $alt: 1;/" "$here/$model.m" >"$out/${model}_$alt.m"
    check "${model}_$alt" "$out/${model}_$alt.m" fail
  done
done

exit $status
