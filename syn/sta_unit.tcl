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

# FAILING END POINTS BY UNIT
# Grouped by the top-level instance of the start and end point (a port is "port", a
# cell of the top module "top"), so that each unit owner reads the paths of the unit.
proc unit_of {pin} {
  if {[$pin is_top_level_port]} {
    return port
  }
  set name [get_full_name $pin]
  set slash [string first / $name]
  set cell [string range $name 0 [expr {$slash - 1}]]
  if {[llength [split [string range $name [expr {$slash + 1}] end] /]] < 2} {
    return top
  }
  return $cell
}
# A path lists its pins from the end point back to the clock source.
set clock_sources {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_sources [get_full_name $source]
  }
}
set groups [dict create]
foreach path_end $failing {
  set pins [[$path_end path] pins]
  if {[lsearch -exact $clock_sources [get_full_name [lindex $pins end]]] >= 0} {
    set pins [lrange $pins 0 end-1]
  }
  set key "[unit_of [lindex $pins end]] [unit_of [lindex $pins 0]]"
  set slack [expr {[$path_end slack] * 1e12}]
  if {![dict exists $groups $key]} {
    dict set groups $key [list 0 $slack]
  }
  lassign [dict get $groups $key] count worst
  dict set groups $key [list [incr count] [expr {min($worst, $slack)}]]
}
set by_unit [open $reports/sta_failing.txt w]
puts $by_unit "# start_unit end_unit end_points worst_slack_ps"
foreach key [lsort [dict keys $groups]] {
  lassign [dict get $groups $key] count worst
  puts $by_unit "$key $count [format %.1f $worst]"
}
close $by_unit
puts $summary "setup_tns [format %.1f [total_negative_slack -max]]"
puts $summary "hold_slack [format %.1f [worst_slack -min]]"

# UNIT BOUNDARIES
# A linked bru_top netlist keeps each unit as a hierarchical instance. Paths that leave
# a unit through one of its output ports are reported apart, to read the paths between units.
set boundary {}
foreach inst [get_cells *] {
  if {[get_property $inst is_hierarchical]} {
    lappend boundary {*}[get_pins -of_objects $inst -filter "direction == output"]
  }
}
if {[llength $boundary] > 0} {
  report_checks -path_delay max -through $boundary -group_path_count 5 \
    -fields {fanout cap slew input_pins} -digits 1 > $reports/sta_boundary.txt
  set path_end [lindex [find_timing_paths -path_delay max -through $boundary] 0]
  puts $summary "boundary_setup_slack [format %.1f [expr {[$path_end slack] * 1e12}]]"
  set path_end [lindex [find_timing_paths -path_delay min -through $boundary] 0]
  puts $summary "boundary_hold_slack [format %.1f [expr {[$path_end slack] * 1e12}]]"
}
close $summary
