#!/usr/bin/env bash
# Build and run tests on their fixed seeds, then print the tally.
# Arguments are unit test names (dv/unit/<name>) or "top" for every line of
# dv/top/tests.txt.
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
jobs=${JOBS:-2}
known=dv/known_failures.txt
passed=0
failed=0
known_failed=0

build_tb() { # <build dir> <top module> <file list>
  mkdir -p "$1"
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique --build-jobs "$jobs" \
    -Irtl/include -Idv/tb -Mdir "$1" --top-module "$2" -f "$3" >"$1/build.log" 2>&1
}

run_one() { # <test name> <binary> <seed> [plusargs]
  local name=$1 bin=$2 seed=$3
  shift 3
  local log
  log=$(dirname "$bin")/$name.seed$seed.log
  timeout 1200 "$bin" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 "$@" >"$log" 2>&1
  if grep -q "^TEST .* PASS" "$log" && ! grep -qE "^TEST .* FAIL|%Error|Assertion failed" "$log"; then
    echo "PASS $name seed $seed"
    passed=$((passed + 1))
  elif [ -f "$known" ] && grep -q "^$name " "$known"; then
    echo "KNOWN $name seed $seed ($(grep "^$name " "$known" | cut -d' ' -f2-))"
    known_failed=$((known_failed + 1))
  else
    echo "FAIL $name seed $seed: $(grep -m1 -E "^TEST .* FAIL|%Error|Assertion failed" "$log" || echo 'no verdict line')"
    failed=$((failed + 1))
  fi
}

for name in "$@"; do
  if [ "$name" = top ]; then
    if ! build_tb "$build/top" tb_top dv/top/sources.f; then
      echo "FAIL top (build, see $build/top/build.log)"
      failed=$((failed + 1))
      continue
    fi
    while read -r test seeds; do
      case "$test" in "" | \#*) continue ;; esac
      for seed in $seeds; do
        run_one "top_$test" "$build/top/Vtb_top" "$seed" +test="$test"
      done
    done <dv/top/tests.txt
    continue
  fi
  dir=dv/unit/$name
  if ! build_tb "$build/$name" "tb_$name" "$dir/sources.f"; then
    echo "FAIL $name (build, see $build/$name/build.log)"
    failed=$((failed + 1))
    continue
  fi
  seeds=1
  [ -f "$dir/seeds" ] && seeds=$(cat "$dir/seeds")
  for seed in $seeds; do
    run_one "$name" "$build/$name/Vtb_$name" "$seed"
  done
done

echo "$known_failed known failures listed in the README"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
