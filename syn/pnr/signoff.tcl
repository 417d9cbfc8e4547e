# =============================================================================
# signoff.tcl : routing and per-corner slack summary after the final report
# =============================================================================

# Sourced by the flow after its final report, with the parasitics of the
# routed design loaded. Writes one line per figure to 6_signoff.rpt.

proc worst_slack {path_delay scene} {
  sta::with_output_to_variable text {
    report_checks -path_delay $path_delay -scenes $scene -group_path_count 1 -digits 2
  }
  # One path per path group, so the worst is the least of them
  set slacks {}
  foreach {line slack verdict} [regexp -all -inline {(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)} $text] {
    lappend slacks $slack
  }
  if {[llength $slacks] == 0} {
    return none
  }
  return [tcl::mathfunc::min {*}$slacks]
}

set signoff [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# Worst setup and hold slack at each corner
foreach scene $::env(CORNERS) {
  puts $signoff "setup_slack $scene [worst_slack max $scene]"
  puts $signoff "hold_slack $scene [worst_slack min $scene]"
}

# Signal nets with two or more pins and no routed wire
set routed_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  } else {
    incr routed_nets
  }
}
puts $signoff "routed_nets $routed_nets"
puts $signoff "unrouted_nets $unrouted_nets"

close $signoff
