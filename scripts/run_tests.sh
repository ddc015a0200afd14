#!/usr/bin/env bash
# Build each testbench once, run its seeds in parallel, then print the tally.
# Arguments are unit test names (dv/unit/<name>), "top" for every line of
# dv/top/tests.txt (or of the list that TOP_TESTS names) and "top_small" for
# every line of dv/top/tests_small.txt (or TOP_SMALL_TESTS), run on the
# testbench built at the reduced size.
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
jobs=${JOBS:-2}
known=dv/known_failures.txt
results=$build/results
mkdir -p "$results"
rm -f "$results"/*

# MUTANT START
# make ci starts the mutants once this file holds the start time of a test
# step whose runs have all started (or that has ended).
started=$(date +%s)
rm -f "$build/test_runs_started"
all_started() { [ -f "$build/test_runs_started" ] || echo "$started" >"$build/test_runs_started"; }
trap all_started EXIT

# Mutant copies of the tree compile mostly the same C++, so a shared
# compiler cache saves most of their build time.
if command -v ccache >/dev/null 2>&1; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$PWD/$build/ccache}
  export CCACHE_BASEDIR=$PWD
  export CCACHE_NOHASHDIR=1
fi

is_top() { [ "$1" = top ] || [ "$1" = top_small ]; }
tb_top() { is_top "$1" && echo tb_top || echo "tb_$1"; }
tb_list() { is_top "$1" && echo dv/top/sources.f || echo "dv/unit/$1/sources.f"; }
tb_defines() { [ "$1" = top_small ] && echo +define+BRU_TB_SMALL; }
tb_tests() {
  case "$1" in
    top) echo "${TOP_TESTS:-dv/top/tests.txt}" ;;
    top_small) echo "${TOP_SMALL_TESTS:-dv/top/tests_small.txt}" ;;
  esac
}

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
    -Irtl/include -Idv/tb -Mdir "$dir" --top-module "$(tb_top "$1")" $(tb_defines "$1") \
    -f "$(tb_list "$1")" >"$dir/build.log" 2>&1; then
    echo "FAIL $1 (build, see $dir/build.log)" >"$results/$1.build"
  fi
}

# KNOWN FAILURES
# Each line of dv/known_failures.txt holds four fields separated by tabs: the
# run name (top_<test>, top_small_<test> or the unit), its seeds separated by
# spaces, an extended regular expression and the reason. A failing run is
# KNOWN only when a line lists its seed, it ended with its TEST FAIL line, it
# has no %Error or Assertion failed, its ERRORS line counts exactly the error
# lines it printed, and the expression matches each of them and the reason on
# the TEST line. An error line holds the word ERROR or ASSERTION.
error_line='\<(ERROR|ASSERTION)\>'

check_known() {
  local n=0 name seeds pattern reason extra problem
  [ -f "$known" ] || return 0
  while IFS=$'\t' read -r name seeds pattern reason extra; do
    n=$((n + 1))
    case "$name" in "" | \#*) continue ;; esac
    problem=
    if [ -z "$reason" ] || [ -n "$extra" ] || ! [[ "$seeds" =~ ^[0-9]+( [0-9]+)*$ ]]; then
      problem="not four fields (test, seeds, pattern, reason) separated by tabs"
    else
      printf '' | grep -qE -- "$pattern" 2>/dev/null
      if [ $? -eq 2 ]; then
        problem="pattern is not an extended regular expression"
      elif echo | grep -qE -- "$pattern"; then
        problem="pattern matches an empty line, so it matches any error"
      fi
    fi
    if [ -n "$problem" ]; then echo "FAIL $known line $n: $problem"; fi
  done <"$known"
}

# Sets known_reason, or known_why when the run is listed but not covered
known_failure() { # <run name> <test name> <seed> <log>
  local name=$1 test=$2 seed=$3 log=$4 seeds pattern reason extra errors printed unmatched
  known_reason=
  known_why=
  [ -f "$known" ] || return 1
  grep -q "^$name"$'\t' "$known" || return 1
  if ! grep -q "^TEST $test FAIL" "$log"; then
    known_why="no TEST $test FAIL line"
    return 1
  fi
  if grep -qE "%Error|Assertion failed" "$log"; then
    known_why="a %Error or Assertion failed line"
    return 1
  fi
  errors=$(sed -n 's/^ERRORS \([0-9][0-9]*\)$/\1/p' "$log" | tail -n 1)
  printed=$(grep -E "$error_line" "$log" | grep -vc "^TEST ")
  if [ -z "$errors" ]; then
    known_why="no ERRORS line to count the error lines against"
    return 1
  fi
  if [ "$errors" -ne "$printed" ]; then
    known_why="$errors errors, $printed of them printed"
    return 1
  fi
  known_why="seed $seed is not listed"
  while IFS=$'\t' read -r listed seeds pattern reason extra; do
    [ "$listed" = "$name" ] || continue
    case " $seeds " in *" $seed "*) ;; *) continue ;; esac
    unmatched=$({
      grep -E "$error_line" "$log" | grep -v "^TEST "
      grep "^TEST $test FAIL" "$log" | sed "s/^TEST $test FAIL //"
    } | grep -m1 -vE -- "$pattern")
    if [ -n "$unmatched" ]; then
      known_why="not the listed failure: $unmatched"
      continue
    fi
    known_reason=$reason
    return 0
  done <"$known"
  return 1
}

run_one() { # <run name> <binary> <seed> [plusargs]
  local name=$1 bin=$2 seed=$3 test=$1 log verdict arg
  shift 3
  for arg in "$@"; do
    case "$arg" in +test=*) test=${arg#+test=} ;; esac
  done
  log=$(dirname "$bin")/$name.seed$seed.log
  # A wall-clock guard against a hung process only; the testbench's own cycle
  # watchdog ends a run that does not progress. The longest run takes about
  # 15 minutes with coverage counters on a loaded machine.
  nice -n "${run_nice:-0}" timeout 2400 "$bin" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +verilator+coverage+file+"$(dirname "$bin")/coverage_$name.seed$seed.dat" "$@" >"$log" 2>&1
  if grep -q "^TEST .* PASS" "$log" && ! grep -qE "^TEST .* FAIL|%Error|Assertion failed" "$log"; then
    verdict="PASS $name seed $seed"
  elif known_failure "$name" "$test" "$seed" "$log"; then
    verdict="KNOWN $name seed $seed ($known_reason)"
  else
    verdict="FAIL $name seed $seed: $(grep -m1 -E "^TEST .* FAIL|%Error|Assertion failed" "$log" || echo 'no verdict line')"
    [ -n "$known_why" ] && verdict="$verdict (listed in $known, but $known_why)"
  fi
  echo "$verdict" >"$results/$name.seed$seed"
}

# A malformed line of the known failures fails the run.
known_problems=$(check_known)
[ -n "$known_problems" ] && echo "$known_problems" >"$results/known_failures"

seeds_of() { # <unit name>
  if [ -f "dv/unit/$1/seeds" ]; then cat "dv/unit/$1/seeds"; else echo 1; fi
}

top_runs=()
unit_runs=()
queue_runs() { # <name>
  local name=$1 bin test seeds seed
  bin=$build/$name/V$(tb_top "$name")
  if is_top "$name"; then
    while read -r test seeds; do
      case "$test" in "" | \#*) continue ;; esac
      for seed in $seeds; do
        top_runs+=("${name}_$test $bin $seed +test=$test +pcap_dir=$build/$name")
      done
    done <"$(tb_tests "$name")"
  else
    for seed in $(seeds_of "$name"); do unit_runs+=("$name $bin $seed"); done
  fi
}

# A mutant run (FIRST_FAIL=1) needs one failing seed, so its runs go one after
# another and stop there.
if [ "${FIRST_FAIL:-0}" = 1 ]; then
  for name in "$@"; do
    build_tb "$name" 2
    [ -f "$results/$name.build" ] || queue_runs "$name"
  done
  for entry in "${top_runs[@]}" "${unit_runs[@]}"; do
    read -r -a run <<<"$entry"
    run_one "${run[@]}"
    grep -q "^FAIL " "$results/${run[0]}.seed${run[2]}" && break
  done
  cat "$results"/* 2>/dev/null | sort
  failed=$(cat "$results"/* 2>/dev/null | grep -c "^FAIL ")
  echo "$failed failed"
  [ "$failed" -eq 0 ]
  exit
fi

# SCHEDULE
# A build holds as many of the JOBS slots as it has compile jobs, a run holds
# one. The top-level testbench is the longest build, so it starts first with
# half of the slots and a few unit builds share the rest, overcommitting them
# as before. Runs of a testbench start in the free slots as soon as it is
# built, top-level runs ahead of unit runs. Runs started while the top-level
# testbench still builds are niced, so they take only what that build leaves.
declare -A weight=() builder=()
pending=()

used() {
  local total=0 pid
  for pid in $(jobs -rp); do total=$((total + ${weight[$pid]:-0})); done
  echo "$total"
}

running() { # <pid>
  local pid
  for pid in $(jobs -rp); do [ "$pid" = "$1" ] && return 0; done
  return 1
}

for name in "$@"; do
  if [ "$name" = top ]; then
    build_tb top $(((jobs + 1) / 2)) &
    weight[$!]=$(((jobs + 1) / 2))
    builder[top]=$!
  else
    pending+=("$name")
  fi
done
unit_builds=$(((jobs + 3) / 4 + 1))

while :; do
  # builds that have ended queue their runs
  for name in "${!builder[@]}"; do
    running "${builder[$name]}" && continue
    unset "builder[$name]"
    [ -f "$results/$name.build" ] || queue_runs "$name"
  done

  # unit builds, a few at a time
  building=0
  for name in "${!builder[@]}"; do [ "$name" = top ] || building=$((building + 1)); done
  while [ "${#pending[@]}" -gt 0 ] && [ "$building" -lt "$unit_builds" ]; do
    build_tb "${pending[0]}" 2 &
    weight[$!]=2
    builder[${pending[0]}]=$!
    pending=("${pending[@]:1}")
    building=$((building + 1))
  done

  # runs in the free slots
  while [ $(($(used) + 1)) -le "$jobs" ] && [ $((${#top_runs[@]} + ${#unit_runs[@]})) -gt 0 ]; do
    if [ "${#top_runs[@]}" -gt 0 ]; then
      read -r -a run <<<"${top_runs[0]}"
      top_runs=("${top_runs[@]:1}")
    else
      read -r -a run <<<"${unit_runs[0]}"
      unit_runs=("${unit_runs[@]:1}")
    fi
    if [ -n "${builder[top]:-}" ]; then
      run_nice=10 run_one "${run[@]}" &
    else
      run_one "${run[@]}" &
    fi
    weight[$!]=1
  done

  if [ "${#pending[@]}" -eq 0 ] && [ "${#builder[@]}" -eq 0 ] &&
    [ $((${#top_runs[@]} + ${#unit_runs[@]})) -eq 0 ]; then
    all_started
    [ -z "$(jobs -rp)" ] && break
  fi
  wait -n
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
