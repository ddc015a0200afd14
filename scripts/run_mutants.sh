#!/usr/bin/env bash
# Apply each mutant of the table to a copy of the tree and run its test.
# A mutant is killed when its test fails; a build error or a wall-clock
# time-out is not a kill.
set -u
cd "$(dirname "$0")/.."
root=$PWD
work=${BUILD:-build}/mutants
mkdir -p "$work"
killed=0
survived=0
broken=0
only=${1:-}

while IFS=$'\t' read -r id file line kind operator test old new; do
  case "$id" in "" | \#*) continue ;; esac
  [ -n "$only" ] && [ "$only" != "$id" ] && continue
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv scripts Makefile "$copy/"
  current=$(sed -n "${line}p" "$file" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')
  if [ "$current" != "$old" ]; then
    echo "STALE $id $file:$line (line changed)"
    broken=$((broken + 1))
    continue
  fi
  OLD="$old" NEW="$new" LINE="$line" python3 - "$copy/$file" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
index = int(os.environ["LINE"]) - 1
indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + os.environ["NEW"]
open(path, "w").write("\n".join(lines))
PY
  out=$(cd "$copy" && BUILD=build scripts/run_tests.sh "$test" 2>&1)
  if echo "$out" | grep -q "^FAIL $test (build"; then
    echo "NOBUILD $id ($kind $operator in $file:$line)"
    broken=$((broken + 1))
  elif echo "$out" | grep -qE "^FAIL $test seed [0-9]+: .*(TEST|Assertion|%Error)"; then
    echo "KILLED $id by $test ($kind $operator in $file:$line)"
    killed=$((killed + 1))
  else
    echo "SURVIVED $id ($kind $operator in $file:$line)"
    survived=$((survived + 1))
  fi
  rm -rf "$copy"
done <dv/mutants/table.tsv

echo "$killed killed, $survived survived, $broken not built or stale"
echo "$killed passed, $((survived + broken)) failed"
[ "$survived" -eq 0 ] && [ "$broken" -eq 0 ]
