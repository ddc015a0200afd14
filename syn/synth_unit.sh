#!/usr/bin/env bash
# Synthesize one unit or bru_top with the ORFS flow on ASAP7 and time it with OpenSTA at the slow corner.
set -eu
cd "$(dirname "$0")/.."
top=${1:?usage: syn/synth_unit.sh TOP}
root=$PWD
work=$root/${BUILD:-build}/syn
: "${FLOW_HOME:?FLOW_HOME must name the flow folder of OpenROAD-flow-scripts}"
export TMPDIR=/tmp

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME="$top"
  WORK_HOME="$work" NUM_CORES="${NUM_CORES:-4}")
"${flow[@]}" synth

results=$work/results/asap7/$top/base
reports=$work/reports/asap7/$top/base
libs=$("${flow[@]}" --no-print-directory print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
STA_TOP=$top STA_NETLIST=$results/1_2_yosys.v STA_SDC=$root/syn/constraint.sdc \
  STA_LIBS="$libs" STA_REPORTS=$reports \
  sta -no_splash -exit syn/sta_unit.tcl > "$work/logs/asap7/$top/base/sta.log" 2>&1

stat=$reports/synth_stat.txt
echo "$top: cells $(awk '$3 == "cells" {print $1; exit}' "$stat")"
echo "$top: macros $(awk '/fakeregfile_128x64/ {n += $1} END {print n + 0}' "$stat")"
echo "$top: area_um2 $(awk '/Chip area for module/ {print $NF}' "$stat")"
sed "s/^/$top: /" "$reports/sta_summary.txt"

# A negative setup or hold slack fails the run; it is fixed in the RTL, not in the constraints.
awk '($1 == "setup_slack" || $1 == "hold_slack") && $2 < 0 {bad = 1} END {exit bad}' \
  "$reports/sta_summary.txt" || {
  echo "$top: timing not met at $(sed -n 's/^set clk_period //p' syn/constraint.sdc) ps"
  exit 1
}
