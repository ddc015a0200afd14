#!/usr/bin/env bash
# Place and route one unit with the ORFS flow on ASAP7 and check the routed result.
set -eu
cd "$(dirname "$0")/.."
top=${1:?usage: syn/pnr_unit.sh UNIT [PARAMETER VALUE]...}
shift
params="$*"
root=$PWD
work=$root/${BUILD:-build}/pnr
: "${FLOW_HOME:?FLOW_HOME must name the flow folder of OpenROAD-flow-scripts}"
export TMPDIR=/tmp

# Each size gets its own flow folder (bru_rtt_num_dests8).
nick=$top
set -- $params
while [ $# -ge 2 ]; do
  nick=${nick}_$(echo "$1" | tr 'A-Z' 'a-z')$2
  shift 2
done

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME="$top"
  DESIGN_NICKNAME="$nick" VERILOG_TOP_PARAMS="$params" WORK_HOME="$work"
  NUM_CORES="${NUM_CORES:-2}")
logs=$work/logs/asap7/$nick/base
reports=$work/reports/asap7/$nick/base
mkdir -p "$logs" "$reports"

# The flow's own status is kept, so that a failed stage still shows its figures.
start=$(date +%s)
status=0
"${flow[@]}" ${PNR_TARGET:-finish} > "$logs/pnr.log" 2>&1 || status=$?
echo "run_time_s $(($(date +%s) - start))" > "$reports/pnr_time.txt"
echo "$nick: flow exit status $status (log $logs/pnr.log)"

python3 syn/pnr_check.py "$nick" "$reports" "$logs" || status=1
exit $status
