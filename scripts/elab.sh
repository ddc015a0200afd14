#!/usr/bin/env bash
# Elaborate with Yosys and fail on latches, loops, undriven or multiply driven nets.
set -eu
cd "$(dirname "$0")/.."
flist=$1
top=$2
out=${BUILD:-build}/elab
mkdir -p "$out"
export TMPDIR=/tmp
yosys -q -l "$out/$top.log" -p "
  read_slang -I rtl/include -f $flist --top $top
  hierarchy -check -top $top
  proc
  flatten
  opt_clean
  check -assert
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
" >/dev/null
echo "elab $top: no latch, loop, undriven or multiply driven net"
