#!/usr/bin/env bash
# Synthesize bru_top bottom-up with the ORFS flow on ASAP7 and time the linked netlist with OpenSTA at the slow corner.
set -eu
cd "$(dirname "$0")/.."
root=$PWD
work=$root/${BUILD:-build}/syn
jobs=${SYNTH_JOBS:-4}
: "${FLOW_HOME:?FLOW_HOME must name the flow folder of OpenROAD-flow-scripts}"
export TMPDIR=/tmp

units="bru_ingress bru_splicer bru_slot_alloc bru_mem_if bru_window bru_timer_wheel bru_rtt
  bru_egress_sched bru_pkt_builder bru_rx_parser bru_ctrl bru_loss_monitor bru_arp"
top=bru_top
results=$work/results/asap7/$top/base
reports=$work/reports/asap7/$top/base
logs=$work/logs/asap7/$top/base
mkdir -p "$results" "$reports" "$logs"

# Yosys only: the odb step of the flow is not needed for timing. A run past
# SYNTH_UNIT_LIMIT (a timeout duration, 0 for none) fails.
run_flow() {
  timeout "${SYNTH_UNIT_LIMIT:-0}" make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" \
    NUM_CORES=1 "$@" do-yosys-canonicalize do-yosys
}

# TOP-LEVEL GLUE
# SYNTH_TOP_PARAMS sets parameters of bru_top ("NUM_DESTS 8"), which reach the units
# through the glue netlist. make gate uses it for a reduced size.
echo "$top: glue logic with the units as black boxes"
run_flow DESIGN_NAME=$top DESIGN_NICKNAME=${top}_glue SYNTH_BLACKBOXES="$units" \
  VERILOG_TOP_PARAMS="${SYNTH_TOP_PARAMS:-}" > "$logs/glue.log" 2>&1

# UNIT PLAN
# One netlist per distinct parameter set, taken from the glue netlist. The builder
# declares PORT but never reads it, so its four instances share one netlist.
python3 - "$work/results/asap7/${top}_glue/base/1_2_yosys.v" "$results" "$units" <<'EOF'
import re, sys, pathlib
glue, out, units = sys.argv[1], pathlib.Path(sys.argv[2]), sys.argv[3].split()
unused = {"bru_pkt_builder": {"PORT"}}
declared = {}
for path in pathlib.Path("rtl").rglob("bru_*.v"):
    if path.stem in units:
        text = re.sub(r"//.*", "", path.read_text())
        declared[path.stem] = re.findall(r"^\s*parameter\s+(?:\[[^]]*\]\s*)?(\w+)", text, re.M)
        for name in unused.get(path.stem, ()):
            if len(re.findall(r"\b%s\b" % name, text)) != 1:
                sys.exit("%s reads %s, so its instances need their own netlists" % (path.stem, name))
text = open(glue).read()
instance = re.compile(r"(\n\s*)(%s) #\((.*?)\n\s*\)\s*(\\\S+|\w+)\s*\(" % "|".join(units), re.S)
found = []
for m in instance.finditer(text):
    values = dict(re.findall(r"\.(\w+)\(([^)]*)\)", m.group(3)))
    params = {}
    for name in declared[m.group(2)]:
        if name not in unused.get(m.group(2), ()):
            value = values[name]
            params[name] = int(value.split("b")[-1], 2) if "'" in value else int(value)
    found.append((m, tuple(sorted(params.items()))))
sets = {}
for m, params in found:
    variants = sets.setdefault(m.group(2), [])
    if params not in variants:
        variants.append(params)
plan, names = [], {}
for module, variants in sets.items():
    for params in variants:
        differ = [k for k, v in params if len({dict(p)[k] for p in variants}) > 1]
        nick = "_".join([module] + ["%s%d" % (k.lower(), dict(params)[k]) for k in differ])
        names[(module, params)] = nick
        plan.append("%s %s %s" % (nick, module, " ".join("%s %d" % kv for kv in params)))
cells = {m.start(): names[(m.group(2), p)] for m, p in found}
netlist = instance.sub(lambda m: "%s%s %s (" % (m.group(1), cells[m.start()], m.group(4)), text)
(out / "glue.v").write_text(netlist)
(out / "unit_plan.txt").write_text("\n".join(plan) + "\n")
(out / "unit_instances.txt").write_text(
    "\n".join("%s %s" % (cells[m.start()], m.group(4)) for m, p in found) + "\n")
EOF

# UNIT RUNS
# Largest units first so that the parallel runs end close together. SYNTH_REUSE=1
# keeps a unit netlist already in the build folder, to link a run that was
# stopped. It is valid only for the same RTL and parameters.
order="bru_ctrl bru_ingress bru_window bru_egress_sched bru_splicer bru_slot_alloc bru_pkt_builder
  bru_rx_parser bru_mem_if bru_timer_wheel bru_loss_monitor bru_rtt bru_arp"
running=0
: > "$results/failed_units.txt"
for module in $order; do
  while read -r nick name params; do
    [ "$name" = "$module" ] || continue
    if [ "${SYNTH_REUSE:-0}" = 1 ] && [ -s "$work/results/asap7/$nick/base/1_2_yosys.v" ]; then
      echo "$top: unit $nick kept from an earlier run"
      continue
    fi
    if [ "$running" -ge "$jobs" ]; then
      wait -n
      running=$((running - 1))
    fi
    echo "$top: unit $nick"
    { run_flow DESIGN_NAME="$module" DESIGN_NICKNAME="$nick" VERILOG_TOP_PARAMS="$params" \
      > "$logs/$nick.log" 2>&1 || echo "$nick $module" >> "$results/failed_units.txt"; } &
    running=$((running + 1))
  done < "$results/unit_plan.txt"
done
wait

# LINKED NETLIST
# A unit whose run failed is linked as an empty box so that the rest is still timed.
# Paths into and out of it are then not timed, and the run fails at the end.
yosys -q -p "read_rtlil $work/results/asap7/${top}_glue/base/1_1_yosys_canonicalize.rtlil;
  write_verilog -noattr -blackboxes $results/boxes.v"
cp "$results/glue.v" "$results/1_2_yosys.v"
while read -r nick module params; do
  if grep -q "^$nick " "$results/failed_units.txt"; then
    echo "$top: unit $nick failed, linked as an empty box (see $logs/$nick.log)" >&2
    sed -n "/^module $module(/,/^endmodule/p" "$results/boxes.v"
  else
    cat "$work/results/asap7/$nick/base/1_2_yosys.v"
  fi | sed "s/^module $module(/module $nick(/" >> "$results/1_2_yosys.v"
done < "$results/unit_plan.txt"

# TIMING
libs=$(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME=$top \
  WORK_HOME="$work" --no-print-directory print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
STA_TOP=$top STA_NETLIST=$results/1_2_yosys.v STA_SDC=$root/syn/constraint.sdc \
  STA_LIBS="$libs" STA_REPORTS=$reports \
  sta -no_splash -exit syn/sta_unit.tcl > "$logs/sta.log" 2>&1

# SUMMARY
# Cells, macros and area are summed over the unit instances and the glue.
stat() { awk -v key="$2" '
  $3 == "cells" && !c {c = $1}
  /fakeregfile_128x64/ {m += $1}
  /Chip area for module/ {a = $NF}
  /   bru_/ {b += $1}
  END {print (key == "cells" ? c - b : key == "macros" ? m + 0 : a)}' "$1"; }
for key in cells macros area; do
  total=$(stat "$work/reports/asap7/${top}_glue/base/synth_stat.txt" $key)
  while read -r nick path; do
    grep -q "^$nick " "$results/failed_units.txt" && continue
    total=$(echo "$total + $(stat "$work/reports/asap7/$nick/base/synth_stat.txt" $key)" | bc)
  done < "$results/unit_instances.txt"
  echo "$top: $key $total"
done | sed 's/: area /: area_um2 /'
sed "s/^/$top: /" "$reports/sta_summary.txt"

if [ -s "$results/failed_units.txt" ]; then
  echo "$top: not timed: $(cut -d' ' -f1 "$results/failed_units.txt" | tr '\n' ' ')"
  exit 1
fi

# A negative setup or hold slack fails the run; it is fixed in the RTL, not in the constraints.
awk '($1 == "setup_slack" || $1 == "hold_slack") && $2 < 0 {bad = 1} END {exit bad}' \
  "$reports/sta_summary.txt" || {
  echo "$top: timing not met at $(sed -n 's/^set clk_period //p' syn/constraint.sdc) ps"
  exit 1
}
