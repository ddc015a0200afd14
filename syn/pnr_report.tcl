# Sign-off figures of a routed unit for syn/pnr_check.py, one "name [corner] value" per line.
# Run by the flow after its final report, on the extracted parasitics.
set signoff [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    if {[catch {
      set path_end [lindex [find_timing_paths -path_delay $delay -scenes $corner \
        -group_path_count 1] 0]
      puts $signoff "${check}_slack $corner [format %.1f [expr {[$path_end slack] * 1e12}]]"
    } message]} {
      puts $signoff "error ${check}_slack $corner [string map {\n { }} $message]"
    }
  }
}

# ROUTING
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] == "NULL"} {
    incr unrouted
  }
}
puts $signoff "unrouted_nets $unrouted"
close $signoff
