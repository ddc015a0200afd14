#!/usr/bin/env bash
# Build each testbench once, run its seeds in parallel, then print the tally.
# Arguments are unit test names (dv/unit/<name>) or "top" for every line of
# dv/top/tests.txt.
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
jobs=${JOBS:-2}
known=dv/known_failures.txt
results=$build/results
mkdir -p "$results"
rm -f "$results"/*

# Mutant copies of the tree compile mostly the same C++, so a shared
# compiler cache saves most of their build time.
if command -v ccache >/dev/null 2>&1; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$PWD/$build/ccache}
  export CCACHE_BASEDIR=$PWD
  export CCACHE_NOHASHDIR=1
fi

slots() { # wait until fewer than $1 background jobs run
  while [ "$(jobs -rp | wc -l)" -ge "$1" ]; do wait -n; done
}

tb_top() { [ "$1" = top ] && echo tb_top || echo "tb_$1"; }
tb_list() { [ "$1" = top ] && echo dv/top/sources.f || echo "dv/unit/$1/sources.f"; }

# COVERAGE=1 adds line, branch and cover-point counters to every build and run.
coverage_flags=()
[ "${COVERAGE:-0}" = 1 ] && coverage_flags=(--coverage-line --coverage-user)

build_tb() { # <name> <compile jobs>
  local dir=$build/$1
  mkdir -p "$dir"
  rm -f "$dir"/coverage_*.dat
  # Initial-value code runs once, so it is compiled without optimization.
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique --build-jobs "$2" "${coverage_flags[@]}" \
    -MAKEFLAGS "OPT_SLOW=-O0 OPT_FAST=-O1" \
    -Irtl/include -Idv/tb -Mdir "$dir" --top-module "$(tb_top "$1")" \
    -f "$(tb_list "$1")" >"$dir/build.log" 2>&1; then
    echo "FAIL $1 (build, see $dir/build.log)" >"$results/$1.build"
  fi
}

run_one() { # <test name> <binary> <seed> [plusargs]
  local name=$1 bin=$2 seed=$3 log verdict
  shift 3
  log=$(dirname "$bin")/$name.seed$seed.log
  timeout 1200 "$bin" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +verilator+coverage+file+"$(dirname "$bin")/coverage_$name.seed$seed.dat" "$@" >"$log" 2>&1
  if grep -q "^TEST .* PASS" "$log" && ! grep -qE "^TEST .* FAIL|%Error|Assertion failed" "$log"; then
    verdict="PASS $name seed $seed"
  elif [ -f "$known" ] && grep -q "^$name " "$known"; then
    verdict="KNOWN $name seed $seed ($(grep "^$name " "$known" | cut -d' ' -f2-))"
  else
    verdict="FAIL $name seed $seed: $(grep -m1 -E "^TEST .* FAIL|%Error|Assertion failed" "$log" || echo 'no verdict line')"
  fi
  echo "$verdict" >"$results/$name.seed$seed"
}

# BUILD
# The top-level testbench is the longest build, so it starts first with
# half of the jobs, and the unit testbenches share the rest.
for name in "$@"; do
  if [ "$name" = top ]; then
    build_tb top $(((jobs + 1) / 2)) &
  fi
done
for name in "$@"; do
  [ "$name" = top ] && continue
  slots $(((jobs + 3) / 4 + 1))
  build_tb "$name" 2 &
done
wait

# RUN
for name in "$@"; do
  [ -f "$results/$name.build" ] && continue
  bin=$build/$name/V$(tb_top "$name")
  if [ "$name" = top ]; then
    while read -r test seeds; do
      case "$test" in "" | \#*) continue ;; esac
      for seed in $seeds; do
        slots "$jobs"
        run_one "top_$test" "$bin" "$seed" +test="$test" &
      done
    done <dv/top/tests.txt
  else
    seeds=1
    [ -f "dv/unit/$name/seeds" ] && seeds=$(cat "dv/unit/$name/seeds")
    for seed in $seeds; do
      slots "$jobs"
      # A mutant run (FIRST_FAIL=1) needs one failing seed, so it stops there.
      if [ "${FIRST_FAIL:-0}" = 1 ]; then
        wait
        cat "$results/$name".seed* 2>/dev/null | grep -q "^FAIL " && break
      fi
      run_one "$name" "$bin" "$seed" &
    done
  fi
done
wait

# TALLY
cat "$results"/* 2>/dev/null | sort
passed=$(cat "$results"/* 2>/dev/null | grep -c "^PASS ")
failed=$(cat "$results"/* 2>/dev/null | grep -c "^FAIL ")
known_failed=$(cat "$results"/* 2>/dev/null | grep -c "^KNOWN ")
echo "$known_failed known failures listed in the README"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
