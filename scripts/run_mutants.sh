#!/usr/bin/env bash
# Apply each mutant of the table to a copy of the tree and run its test.
# A mutant is killed when its test fails; a build error or a wall-clock
# time-out is not a kill. Mutants run in parallel, each on its own copy.
set -u
cd "$(dirname "$0")/.."
root=$PWD
work=${BUILD:-build}/mutants
jobs=${JOBS:-2}
mkdir -p "$work"
rm -f "$work"/*.verdict
only=${1:-}
export CCACHE_DIR=${CCACHE_DIR:-$root/${BUILD:-build}/ccache}

mutant() { # <id> <file> <line> <kind> <operator> <test> <old> <new>
  local id=$1 file=$2 line=$3 kind=$4 operator=$5 test=$6 old=$7 new=$8
  local copy=$work/$id current out verdict
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv scripts Makefile "$copy/"
  current=$(sed -n "${line}p" "$file" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')
  if [ "$current" != "$old" ]; then
    # Edits above the line move it: take the one line of the file with the same text.
    moved=$(OLD="$old" awk '{ text = $0; gsub(/^[ \t]+|[ \t]+$/, "", text) } text == ENVIRON["OLD"] { print NR }' "$file")
    if [ "$(echo "$moved" | grep -c .)" -ne 1 ]; then
      echo "STALE $id $file:$line (line changed)" >"$work/$id.verdict"
      rm -rf "$copy"
      return
    fi
    line=$moved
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
  out=$(cd "$copy" && BUILD=build JOBS=1 FIRST_FAIL=1 scripts/run_tests.sh "$test" 2>&1)
  if echo "$out" | grep -q "^FAIL $test (build"; then
    verdict="NOBUILD $id ($kind $operator in $file:$line)"
  elif echo "$out" | grep -qE "^FAIL $test seed [0-9]+: .*(TEST|Assertion|%Error)"; then
    verdict="KILLED $id by $test ($kind $operator in $file:$line)"
  else
    verdict="SURVIVED $id ($kind $operator in $file:$line)"
  fi
  echo "$verdict" >"$work/$id.verdict"
  rm -rf "$copy"
}

# Mutants of the slowest testbenches to build start first, taking the build
# times of the last `make test` where there are any.
build_seconds() { # <test>
  local seconds
  seconds=$(grep -o "Walltime [0-9]*" "${BUILD:-build}/$1/build.log" 2>/dev/null | cut -d' ' -f2)
  echo "${seconds:-0}"
}
order=$(while IFS=$'\t' read -r id file line kind operator test old new; do
  case "$id" in "" | \#*) continue ;; esac
  printf '%s\t%s\n' "$(build_seconds "$test")" "$id"
done <dv/mutants/table.tsv | sort -k1,1nr -s | cut -f2)

for next in $order; do
  row=$(awk -F'\t' -v id="$next" '$1 == id' dv/mutants/table.tsv)
  IFS=$'\t' read -r id file line kind operator test old new <<<"$row"
  [ -n "$only" ] && [ "$only" != "$id" ] && continue
  # A survivor that no test can show is waived on a comment line of the table, with its reason.
  waiver=$(grep "^# waived $id: " dv/mutants/table.tsv | cut -d' ' -f4-)
  if [ -n "$waiver" ]; then
    echo "WAIVED $id ($waiver)" >"$work/$id.verdict"
    continue
  fi
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  mutant "$id" "$file" "$line" "$kind" "$operator" "$test" "$old" "$new" &
done
wait

cat "$work"/*.verdict 2>/dev/null | sort -k2
killed=$(cat "$work"/*.verdict 2>/dev/null | grep -c "^KILLED ")
survived=$(cat "$work"/*.verdict 2>/dev/null | grep -c "^SURVIVED ")
broken=$(cat "$work"/*.verdict 2>/dev/null | grep -cE "^(NOBUILD|STALE) ")
waived=$(cat "$work"/*.verdict 2>/dev/null | grep -c "^WAIVED ")
echo "$killed killed, $survived survived, $broken not built or stale, $waived waived"
echo "$killed passed, $((survived + broken)) failed"
[ "$survived" -eq 0 ] && [ "$broken" -eq 0 ]
