# =============================================================================
# synth.tcl : gatesyn synthesis and timing of alm_top
# =============================================================================

# Settings arrive in ALM_SYNTH_* variables from tools.mk. Liberty files are
# read in the order given, standard cells first, because the first one sets
# the time unit.

proc setting {name args} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  if {[llength $args] == 0} {
    error "synth.tcl: $name is not set"
  }
  return [lindex $args 0]
}

# Expand a file list, nested lists relative to their own folder
proc read_file_list {path} {
  set folder [file dirname $path]
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set files {}
  foreach line [split $text "\n"] {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^-[Ff]\s+(\S+)$} $line -> nested]} {
      lappend files {*}[read_file_list [file join $folder $nested]]
    } else {
      lappend files [file join $folder $line]
    }
  }
  return $files
}

set root     [setting ALM_ROOT]
set out      [setting ALM_SYNTH_OUT]
set top      [setting ALM_SYNTH_TOP alm_top]
set filelist [setting ALM_SYNTH_FILELIST]
set sdc      [setting ALM_SYNTH_SDC]
set units    [setting ALM_SYNTH_UNITS]
set inner    [setting ALM_SYNTH_INNER_UNITS {}]
set defines  [setting ALM_SYNTH_DEFINES {}]
set resets   [setting ALM_SYNTH_RESET rst_n]
file mkdir $out

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------

set_thread_count [setting ALM_SYNTH_THREADS 1]
foreach lib [setting ALM_SYNTH_LIBS] {
  read_liberty $lib
}
set_dont_use -quiet [setting ALM_SYNTH_DONT_USE]

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

set_flatten_separator /
set_design_rules -same_polarity
set_memory_limit [setting ALM_SYNTH_MEMORY_MAX_BITS 4096]
set_reset_inputs $resets

set read_options [list -top $top -ignore_assertions]
foreach define $defines {
  lappend read_options -define $define
}
read_rtl {*}$read_options {*}[read_file_list [file join $root $filelist]]
read_sdc [file join $root $sdc]

# -----------------------------------------------------------------------------
# Build and reports
# -----------------------------------------------------------------------------

synthesize
write_netlist $out/$top.v

report_results                                 > $out/results.rpt
report_cell_usage -flat                        > $out/cells.rpt
report_memories                                > $out/memories.rpt
report_check_types -violators                  > $out/design_rules.rpt
report_checks -path_count 10000000 -format end > $out/endpoints.rpt

# The reset input reaches the registers on a net that is buffered only in
# layout, so its paths are reported apart from those that start at a register,
# a macro or another input, which are the ones judged before placement.
set reset_ports [get_ports $resets]
set data_starts [all_registers -clock_pins]
foreach input [all_inputs -no_clocks] {
  if {[lsearch -exact $resets [get_full_name $input]] < 0} {
    lappend data_starts $input
  }
}
report_checks -from $data_starts -path_count 20 -format full        > $out/worst_paths.rpt
report_checks -from $data_starts -path_count 10000000 -format end   > $out/data_endpoints.rpt
report_checks -from $reset_ports -path_count 20 -format full        > $out/reset_paths.rpt
report_checks -from $reset_ports -path_count 10000000 -format end   > $out/reset_endpoints.rpt

# Cells, registers and area of each top-level instance, macros included. In
# the flat netlist only registers and macros carry their instance path, so a
# made-up cell (_12_) goes to the unit whose register or macro inputs it
# drives, to (shared) where it drives those of two units, and to (top) where it
# drives none, such as logic before an output port alone.
proc unit_of {name} {
  set slash [string first / $name]
  if {$slash < 0} {
    return ""
  }
  return [string range $name 0 [expr {$slash - 1}]]
}

set named [dict create]
set unit_cells [dict create]
set unit_registers [dict create]
set unit_area [dict create]
set owner [dict create]
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  set unit [unit_of $name]
  if {$unit ne ""} {
    dict lappend named $unit $cell
    dict set owner $name $unit
  }
}
foreach unit [dict keys $named] {
  set inputs [get_pins -of_objects [dict get $named $unit] -filter "direction == input"]
  foreach cell [get_fanin -to $inputs -only_cells] {
    set name [get_full_name $cell]
    if {![dict exists $owner $name]} {
      dict set owner $name $unit
    } elseif {[dict get $owner $name] ne $unit && [unit_of $name] eq ""} {
      dict set owner $name (shared)
    }
  }
}

foreach cell [get_cells *] {
  set name [get_full_name $cell]
  set unit (top)
  if {[dict exists $owner $name]} {
    set unit [dict get $owner $name]
  }
  if {![dict exists $unit_cells $unit]} {
    dict set unit_cells $unit 0
    dict set unit_registers $unit 0
    dict set unit_area $unit 0.0
  }
  dict incr unit_cells $unit
  dict set unit_area $unit [expr {[dict get $unit_area $unit] + [get_property $cell area]}]
}
# all_registers also returns the RAM macros, which the design totals do not
# count as registers
set registers [dict create]
foreach cell [all_registers -cells] {
  if {[get_property $cell is_macro] || [get_property $cell is_memory]} {
    continue
  }
  set name [get_full_name $cell]
  dict set registers $name 1
  set unit (top)
  if {[dict exists $owner $name]} {
    set unit [dict get $owner $name]
  }
  dict incr unit_registers $unit
}

set channel [open $out/units.rpt w]
foreach unit [dict keys $unit_cells] {
  puts $channel [format "unit %s cells %d registers %d area %.3f" $unit [dict get $unit_cells $unit] \
    [dict get $unit_registers $unit] [dict get $unit_area $unit]]
}
puts $channel "units [dict size $unit_cells]"
close $channel

# Inner instances (u_rr/u_harq_mgr/u_writeback) take their own registers and
# macros and the made-up cells in their fan-in that the top-level count gave
# to their unit. Logic that feeds two inner instances of one unit counts in
# both, so these rows do not add up to the unit.
set channel [open $out/inner_units.rpt w]
foreach unit $inner {
  set prefix $unit/
  set parent [unit_of $unit]
  set cells {}
  if {[dict exists $named $parent]} {
    foreach cell [dict get $named $parent] {
      if {[string first $prefix [get_full_name $cell]] == 0} {
        lappend cells $cell
      }
    }
  }
  set count 0
  set register_count 0
  set area 0.0
  if {[llength $cells] > 0} {
    set inputs [get_pins -of_objects $cells -filter "direction == input"]
    set seen [dict create]
    foreach cell [concat $cells [get_fanin -to $inputs -only_cells]] {
      set name [get_full_name $cell]
      if {[dict exists $seen $name]} {
        continue
      }
      dict set seen $name 1
      if {[string first $prefix $name] == 0} {
        if {[dict exists $registers $name]} {
          incr register_count
        }
      } elseif {[unit_of $name] ne "" || ![dict exists $owner $name] || [dict get $owner $name] ne $parent} {
        continue
      }
      incr count
      set area [expr {$area + [get_property $cell area]}]
    }
  }
  puts $channel [format "inner %s cells %d registers %d area %.3f" $unit $count $register_count $area]
}
puts $channel "inner units [llength $inner]"
close $channel

# Worst data paths into each top-level instance. A generate-loop instance is
# named with its index in brackets (g_core[0].u_ldpc), which a query would read
# as a character class, so every bracket and wildcard of the name is escaped.
# The report file takes the name with brackets as underscores.
foreach unit $units {
  set pattern [string map {\[ \\\[ \] \\\] * \\* ? \\?} $unit]/*
  set report [string map {\[ _ \] _} $unit]
  report_checks -from $data_starts -to $pattern -path_count 3 -format full > $out/paths_$report.rpt
}
foreach unit $inner {
  set pattern [string map {\[ \\\[ \] \\\] * \\* ? \\?} $unit]/*
  set report [string map {\[ _ \] _ / .} $unit]
  report_checks -from $data_starts -to $pattern -path_count 3 -format full > $out/paths_$report.rpt
}

# -----------------------------------------------------------------------------
# Paths from input ports to output ports
# -----------------------------------------------------------------------------

# Every input bit is traced through logic to the endpoints it reaches, and each
# output port among them is one line. The closing count lets a reader tell a
# report without paths from one that stopped early.
set channel [open $out/port_paths.rpt w]
set inputs [all_inputs -no_clocks]
set paths 0
foreach input $inputs {
  set from [get_full_name $input]
  foreach endpoint [get_fanout -from $input -endpoints_only] {
    if {[get_property $endpoint is_port]} {
      puts $channel "path $from -> [get_full_name $endpoint]"
      incr paths
    }
  }
}
puts $channel "inputs [llength $inputs] paths $paths"
close $channel

# The same paths as timed, one line for each output reached
report_checks -from $inputs -to [all_outputs] -path_count 10000000 -format end > $out/port_timing.rpt
