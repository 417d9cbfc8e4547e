# =============================================================================
# macros_ldpc_dp.tcl : macro placement of the decoder datapath
# =============================================================================

# Every macro has its pins on one side, the left one unflipped. The macro
# placer had set the posterior register files against the die's left edge,
# where the router could not reach their pins past the port pins. Here every
# macro turns its pins to open core, and the ports go on the top edge
# (PNR_PIN_EXCLUDE_ldpc_dp in config.mk).

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]

# Macros by array and column
array set macro {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  if {![regexp {u_(posterior|q|check)\\?/.*g_column\\?\[(\d+)} $name -> array column]} {
    error "macros_ldpc_dp.tcl: unexpected macro $name"
  }
  set macro($array,$column) $inst
}

proc macro_size {inst} {
  set master [$inst getMaster]
  set dbu [[ord::get_db_block] getDbUnitsPerMicron]
  return [list [expr {[$master getWidth] / double($dbu)}] [expr {[$master getHeight] / double($dbu)}]]
}

# -----------------------------------------------------------------------------
# Placements
# -----------------------------------------------------------------------------

# Each entry: array, column, the core edge the macro stands against (left or
# right), its distance from that edge and from the core's bottom (um), and
# its orientation. Stacked macros are 3 um apart, so no row fits between
# them. Side-by-side ones are 28 um apart, so the rows between are long
# enough for taps.
set gap 3.0
set check_h [lindex [macro_size $macro(check,0)] 1]
set post_h  [lindex [macro_size $macro(posterior,0)] 1]
set pitch [expr {$check_h + $gap}]

set placements [list \
  [list check     0 left   0.0 0.0                             MY] \
  [list check     1 left   0.0 $pitch                          MY] \
  [list check     2 left   0.0 [expr {2 * $pitch}]             MY] \
  [list q         5 left   0.0 [expr {3 * $pitch}]             MY] \
  [list check     3 right  0.0 0.0                             R0] \
  [list check     4 right  0.0 $pitch                          R0] \
  [list posterior 3 right  0.0 [expr {2 * $pitch + 2.0}]       R0] \
  [list posterior 4 right  0.0 [expr {2 * $pitch + $post_h + 6.0}] R0] \
  [list posterior 0 left  62.0 0.0                             R0] \
  [list posterior 1 left  90.0 0.0                             R0] \
  [list posterior 2 left 118.0 0.0                             R0] \
  [list q         0 left  62.0 73.0                            R0] \
  [list q         1 left  90.0 73.0                            R0] \
  [list q         2 left 118.0 73.0                            R0] \
  [list q         3 left  76.0 123.0                           R0] \
  [list q         4 left 104.0 123.0                           R0] \
]

if {[llength $placements] != [array size macro]} {
  error "macros_ldpc_dp.tcl: [array size macro] macros, [llength $placements] placements"
}

# Track grids of the pin layer (M4, horizontal) and the layer above it (M5)
proc track_grid {layer axis} {
  set block [ord::get_db_block]
  set grid [$block findTrackGrid [[[ord::get_db] getTech] findLayer $layer]]
  set lines [expr {$axis eq "x" ? [$grid getGridX] : [$grid getGridY]}]
  set dbu [$block getDbUnitsPerMicron]
  return [list [expr {[lindex $lines 0] / double($dbu)}] \
              [expr {([lindex $lines 1] - [lindex $lines 0]) / double($dbu)}]]
}
lassign [track_grid M4 y] pin_track_origin pin_track_step
lassign [track_grid M5 x] via_track_origin via_track_step

proc snap_down {value origin step offset} {
  return [expr {$origin + $offset + floor(($value - $origin - $offset) / $step + 1e-6) * $step}]
}

# A left-facing macro's pins end 24 nm short of its power stripes. Where an
# M5 track crossed the pins, the router dropped its vias there and shorted
# them to the stripes, so the macro is
# shifted until the nearest M5 track runs 8 nm outside its pin edge.
set via_clearance 0.008

# Halo of the common settings on every side, soft as the macro placer's, so
# that the taps and end caps at the row ends may stay inside it
set halo [lindex $::env(MACRO_PLACE_HALO) 0]

foreach entry $placements {
  lassign $entry array column edge x y orientation
  if {![info exists macro($array,$column)]} {
    error "macros_ldpc_dp.tcl: no macro for $array column $column"
  }
  set inst $macro($array,$column)
  lassign [macro_size $inst] width height
  if {$edge eq "right"} {
    set left [expr {$core_ux - $x - $width}]
  } else {
    set left [expr {$core_lx + $x}]
  }
  if {$orientation eq "R0"} {
    set left [snap_down $left $via_track_origin $via_track_step $via_clearance]
  }
  set bottom [snap_down [expr {$core_ly + $y}] $pin_track_origin $pin_track_step \
                [expr {-$pin_track_origin}]]
  place_macro -macro_name [$inst getName] -location [list $left $bottom] \
    -orientation $orientation -exact
  $inst setPlacementStatus FIRM

  set box [$inst getBBox]
  set lx [expr {max($core_lx, [$box xMin] / double($dbu) - $halo)}]
  set ly [expr {max($core_ly, [$box yMin] / double($dbu) - $halo)}]
  set ux [expr {min($core_ux, [$box xMax] / double($dbu) + $halo)}]
  set uy [expr {min($core_uy, [$box yMax] / double($dbu) + $halo)}]
  create_blockage -soft -region [list $lx $ly $ux $uy]
  puts [format "macro %-9s %d at %.3f %.3f %s" $array $column $left $bottom $orientation]
}
