# =============================================================================
# signoff.tcl : routing, constraints and slack after the final report
# =============================================================================

# Sourced by the flow after its final report. Writes one line per figure to
# 6_signoff.rpt.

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

# Whether a driver has loads. An output that drives nothing, such as an
# unused read bit of a macro, has no wire to extract.
proc has_loads {name} {
  set driver [get_pins -quiet $name]
  if {[llength $driver] == 0} {
    set driver [get_ports -quiet $name]
  }
  if {[llength $driver] == 0} {
    return 1
  }
  set net [get_nets -quiet -of_objects $driver]
  set loads [get_pins -quiet -of_objects $net -filter "direction == input"]
  set outputs [get_ports -quiet -of_objects $net -filter "direction == output"]
  return [expr {[llength $loads] + [llength $outputs] > 0}]
}

# The flow falls back to estimated wires where it has no extraction rules, so
# the extraction that it wrote is read here, and a missing one stops the step.
read_spef $::env(RESULTS_DIR)/6_final.spef

set signoff [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# Drivers with loads but without extracted wires
sta::with_output_to_variable text { report_parasitic_annotation -report_unannotated }
puts $text
set unannotated none
if {[regexp {Found \d+ unannotated drivers.*Found \d+ partially unannotated} $text]} {
  set unannotated 0
  foreach line [split $text "\n"] {
    if {[string match " *" $line] && [has_loads [string trim $line]]} {
      incr unannotated
    }
  }
}
puts $signoff "unannotated_drivers $unannotated"

# Ports without a min or max delay, unclocked registers, untimed endpoints
# and loops, one warning line for each kind found
sta::with_output_to_variable text { check_setup -verbose }
puts $text
puts $signoff "constraint_warnings [regexp -all -line {^Warning:} $text]"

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

# Every wire reaches every pin of its net
puts $signoff "routed_design [design_is_routed -verbose]"

close $signoff
