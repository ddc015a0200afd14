#!/usr/bin/env bash
# Merge the coverage data of the last `make test` run and check it against the targets.
# Line and branch figures count rtl/ only, less the lines in dv/coverage/exclusions.txt.
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
target=${COVERAGE_TARGET:-90}
out=$build/coverage
mkdir -p "$out"

mapfile -t data < <(find "$build" -path "$build/mutants" -prune -o -name 'coverage_*.dat' -print | sort)
if [ "${#data[@]}" -eq 0 ]; then
  echo "FAIL coverage: no coverage data under $build (run make test with COVERAGE=1 first)"
  echo "0 passed, 1 failed"
  exit 1
fi
if ! verilator_coverage --write "$out/merged.dat" "${data[@]}" >"$out/merge.log" 2>&1 ||
  ! verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" >>"$out/merge.log" 2>&1; then
  echo "FAIL coverage: verilator_coverage failed, see $out/merge.log"
  echo "0 passed, 1 failed"
  exit 1
fi

python3 scripts/coverage_report.py "$out/merged.info" "$out/merged.dat" dv/coverage/exclusions.txt \
  dv/coverage/cover_points.txt "$target"
