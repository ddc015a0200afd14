#!/usr/bin/env bash
# Gate-level check of a reduced bru_top: a reset from X in Icarus and one top-level test in Verilator.
set -u
cd "$(dirname "$0")/.."
root=$PWD
work=$root/${BUILD:-build}/gate
params=${GATE_PARAMS:-NUM_DESTS 4 NUM_SLOTS 1024 FRAME_STATE_ENTRIES 1024 STAGING_PAGES 64}
test=${GATE_TEST:-basic}
seed=${GATE_SEED:-1}
: "${FLOW_HOME:?FLOW_HOME must name the flow folder of OpenROAD-flow-scripts}"
export TMPDIR=/tmp
stdcell=$FLOW_HOME/platforms/asap7/verilog/stdcell
nldm=$FLOW_HOME/platforms/asap7/lib/NLDM
mkdir -p "$work"
status=0

# NETLIST
# synth_top.sh also times the netlist and fails on negative slack, which is not
# this check. Only a unit run that failed, or a missing netlist, stops it here.
# The units are mapped with the flow's ABC area script (GATE_ABC_AREA=1), which
# takes a fraction of the time of its five-pass speed script. Everything before
# ABC is the same as in make synth, but the netlist is not the one it times.
netlist=$work/syn/results/asap7/bru_top/base/1_2_yosys.v
if [ "${GATE_SYNTH:-1}" = 1 ]; then
  echo "gate: synthesizing bru_top with $params"
  ABC_AREA=${GATE_ABC_AREA:-1} BUILD=${BUILD:-build}/gate SYNTH_TOP_PARAMS="$params" \
    syn/synth_top.sh > "$work/synth.log" 2>&1
  echo "gate: synth_top.sh exit status $? after $SECONDS s (log $work/synth.log)"
fi
failed=$work/syn/results/asap7/bru_top/base/failed_units.txt
if [ ! -f "$netlist" ] || [ ! -f "$failed" ] || [ -s "$failed" ]; then
  echo "gate: FAIL no complete netlist (see $work/synth.log)"
  exit 1
fi

# RESET FROM X IN ICARUS
# The platform's cell models keep X through their UDP tables, and every
# flip-flop and macro word starts unknown. This part runs first because the
# Verilator build of the netlist takes far longer.
echo "gate: reset from X in Icarus (log $work/reset.log)"
if iverilog -g2005 -o "$work/reset.vvp" -s tb_gate_reset dv/gate/tb_gate_reset.v \
  dv/gate/fakeregfile_128x64.v "$netlist" "$stdcell"/asap7sc7p5t_*RVT*.v "$stdcell"/empty.v \
  > "$work/reset_build.log" 2>&1; then
  timeout "${GATE_TEST_LIMIT:-3600}" vvp -n "$work/reset.vvp" > "$work/reset.log" 2>&1
  if grep -q "^GATE reset PASS" "$work/reset.log"; then
    echo "gate: $(grep '^GATE reset PASS' "$work/reset.log") after $SECONDS s"
  else
    echo "gate: FAIL reset from X: $(grep -m1 '^GATE reset FAIL' "$work/reset.log" || echo 'no verdict line')"
    status=1
  fi
else
  echo "gate: FAIL the netlist does not build in Icarus (log $work/reset_build.log)"
  status=1
fi

# TOP-LEVEL TEST IN VERILATOR
# Verilator cannot read the UDP tables of the platform's cell models, so the
# cells are written from their Liberty functions by Yosys. The unit checkers
# bind to RTL signals that the netlist does not have, so only the port checker
# is kept. The one test that reads a signal inside the design (ack_at_expiry)
# has that read replaced by 0 in a copy of the tests. The model is compiled
# without C++ optimization, which shortens the build far more than it slows
# the few tens of thousands of cycles of a test.
# GATE_TOP_TEST=0 leaves the test out, for a machine without the memory for the
# build, and the check then fails.
if [ "${GATE_TOP_TEST:-1}" != 1 ]; then
  echo "gate: FAIL top-level test not run (GATE_TOP_TEST=${GATE_TOP_TEST})"
  exit 1
fi
yosys -q -p "read_liberty -ignore_miss_func $(ls "$nldm"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_*.lib.gz \
  "$nldm"/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib | tr '\n' ' '); write_verilog -noattr $work/cells.v"
rm -rf "$work/tests"
cp -r dv/top/tests "$work/tests"
sed -i 's/tb_top\.dut\.u_window\.window_cover\.same_cycle === 1'"'"'b1/1'"'"'b0/' "$work/tests"/*.svh
grep -v -e '^-f ' -e '^dv/checkers/' -e '^+incdir+dv/top/tests' -e 'bru_top_tests_pkg' dv/top/sources.f \
  | sed '/^dv\/top\/tb_top.sv/d' > "$work/sources.f"
cat >> "$work/sources.f" <<EOF2
+incdir+$work/tests
$work/tests/bru_top_tests_pkg.sv
dv/checkers/bru_top_chk.sv
dv/checkers/bru_top_bind.sv
dv/top/tb_top.sv
$work/cells.v
dv/gate/fakeregfile_128x64.v
$netlist
EOF2
echo "gate: building tb_top on the netlist (log $work/verilator.log)"
if verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --build-jobs "${JOBS:-2}" \
  -MAKEFLAGS "OPT_SLOW=-O0 OPT_FAST=-O0 OPT_GLOBAL=-O0" -Irtl/include -Idv/tb -Mdir "$work/top" \
  --top-module tb_top -f "$work/sources.f" > "$work/verilator.log" 2>&1; then
  echo "gate: tb_top built on the netlist after $SECONDS s"
  log=$work/top/$test.seed$seed.log
  timeout "${GATE_TEST_LIMIT:-3600}" "$work/top/Vtb_top" +test="$test" +seed="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 > "$log" 2>&1
  if grep -q "^TEST $test PASS" "$log" && ! grep -qE "^TEST .* FAIL|%Error|Assertion failed" "$log"; then
    echo "gate: PASS $test seed $seed on the netlist after $SECONDS s"
  else
    echo "gate: FAIL $test seed $seed on the netlist: $(grep -m1 -E "^TEST .* FAIL|%Error|Assertion failed" "$log" || echo 'no verdict line') (log $log)"
    status=1
  fi
else
  echo "gate: FAIL tb_top does not build on the netlist (log $work/verilator.log)"
  status=1
fi

exit $status
