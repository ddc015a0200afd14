# Slow-corner setup and hold check of a synthesized netlist with OpenSTA.
# Environment: STA_TOP, STA_NETLIST, STA_SDC, STA_LIBS, STA_REPORTS.
suppress_msg 1140 1212
# The flow lists the macro library twice. Cell libraries come first so that times stay in ps.
set read_libs {}
foreach lib $::env(STA_LIBS) {
  if {[lsearch -exact $read_libs $lib] < 0} {
    read_liberty $lib
    lappend read_libs $lib
  }
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

set reports $::env(STA_REPORTS)
report_units
report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew input_pins} \
  -digits 1 > $reports/sta_setup.txt
report_checks -path_delay min -group_path_count 5 -digits 1 > $reports/sta_hold.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators

# SUMMARY
set summary [open $reports/sta_summary.txt w]
# Start and end are read back from the report, which names the launching register.
set report [open $reports/sta_setup.txt r]
set text [read $report]
close $report
regexp {Startpoint: (\S+)\s+\(([^)]*)\)} $text -> start start_kind
regexp -line {^Endpoint: (\S+)} $text -> end
set path_end [lindex [find_timing_paths -path_delay max -group_path_count 1] 0]
set depth 0
foreach pin [[$path_end path] pins] {
  if {![$pin is_top_level_port] && [get_property $pin direction] == "output"} {
    incr depth
  }
}
if {![string match "*input port*" $start_kind]} {
  incr depth -1
}
puts $summary "setup_slack [format %.1f [expr {[$path_end slack] * 1e12}]]"
puts $summary "startpoint $start"
puts $summary "endpoint $end"
puts $summary "logic_depth $depth"
set failing [find_timing_paths -path_delay max -slack_max 0 -group_path_count 1000000 \
  -endpoint_path_count 1]
puts $summary "setup_failing_endpoints [llength $failing]"
puts $summary "setup_tns [format %.1f [total_negative_slack -max]]"
puts $summary "hold_slack [format %.1f [worst_slack -min]]"
close $summary
