#!/usr/bin/env bash
# Run every proof in formal/ with SymbiYosys, several at once, and print one verdict per proof.
# A proof passes only when sby finishes with PASS; a failure, an undecided induction, a time-out
# or a missing tool fails it.
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}/formal
jobs=${JOBS:-2}
limit=${FORMAL_TIMEOUT:-1200}
results=$build/results
mkdir -p "$results"
rm -f "$results"/*
# abc hangs with an unset or dumb TERM and a long TMPDIR.
export TMPDIR=/tmp

slots() { # wait until fewer than $1 background jobs run
  while [ "$(jobs -rp | wc -l)" -ge "$1" ]; do wait -n; done
}

run_one() { # <proof name>
  local name=$1 dir=$PWD/$build/$1 rc reason start status detail
  rm -rf "$dir"
  start=$(date +%s)
  (cd formal && timeout "$limit" sby -f -d "$dir" "$name.sby") >"$dir.log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q "DONE (PASS" "$dir.log"; then
    echo "PASS formal_$name ($(($(date +%s) - start)) s)" >"$results/$name"
    return
  fi
  if [ $rc -eq 124 ]; then
    reason="time-out after $limit s"
  else
    # UNKNOWN is an induction that did not close, FAIL a counterexample, ERROR a tool problem.
    status=$(grep -m1 -oE "DONE \([A-Z]+" "$dir.log" | sed 's/DONE (//')
    detail=$(grep -m1 -oE "failed assertion [^ ]+ at [^ ]+|ERROR: .*" "$dir.log")
    reason="${status:-sby exit code $rc}${detail:+, $detail}"
  fi
  echo "FAIL formal_$name: $reason (see $dir.log)" >"$results/$name"
}

for tool in sby yosys yosys-smtbmc yosys-abc yices-smt2 bitwuzla; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "FAIL formal: $tool not found"
    echo "0 passed, 1 failed"
    exit 1
  fi
done

proofs=$(cd formal && ls ./*.sby | sed 's#^\./##; s#\.sby$##')
for name in $proofs; do
  slots "$jobs"
  run_one "$name" &
done
wait

passed=0
failed=0
for name in $proofs; do
  if [ -f "$results/$name" ]; then
    cat "$results/$name"
  else
    echo "FAIL formal_$name: no verdict" >"$results/$name"
    cat "$results/$name"
  fi
  if grep -q "^PASS" "$results/$name"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
