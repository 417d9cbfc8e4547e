# =============================================================================
# macros_tp_buffers.tcl : macro placement of the deprecoder symbol buffers
# =============================================================================

# The 15 banks (three buffers of five) each tile into a column of register
# files. Left to the macro placer, the 105 macros stood in tight clusters
# with their pins towards each other and the router ended with some 11,000
# faults on M4 at their pins. Here every bank is one column, every macro has
# its pins on the left towards a channel of open core, and the ports go on
# the top edge (PNR_PIN_EXCLUDE_tp_buffers in config.mk). Each column sits
# on the M5 and M3 track grids as set out below, which the router needs to
# reach the pins without faults.

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]

# Macros by buffer, bank and row
array set macro {}
set buffers 0
set banks 0
set rows 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  if {![regexp {g_buffer\\?\[(\d+)\\?\]\.g_bank\\?\[(\d+)\\?\].*g_row\\?\[(\d+)\\?\]} $name -> buffer bank row]} {
    error "macros_tp_buffers.tcl: unexpected macro $name"
  }
  set macro($buffer,$bank,$row) $inst
  set buffers [expr {max($buffers, $buffer + 1)}]
  set banks   [expr {max($banks, $bank + 1)}]
  set rows    [expr {max($rows, $row + 1)}]
}
if {[array size macro] != $buffers * $banks * $rows} {
  error "macros_tp_buffers.tcl: [array size macro] macros, not $buffers x $banks x $rows"
}

set master [$macro(0,0,0) getMaster]
set width  [expr {[$master getWidth] / double($dbu)}]
set height [expr {[$master getHeight] / double($dbu)}]

# -----------------------------------------------------------------------------
# Grid
# -----------------------------------------------------------------------------

# Columns share the core width with one channel left of each, and stacked
# macros are 3 um apart, so no row fits between them. A channel under 14 um
# would hold rows too short for taps.
set columns [expr {$buffers * $banks}]
set channel [expr {($core_ux - $core_lx - $columns * $width) / ($columns + 1)}]
set gap 3.0
if {$channel < 14.0} {
  error [format "macros_tp_buffers.tcl: channels of %.1f um, the core is too narrow" $channel]
}
if {$rows * ($height + $gap) > $core_uy - $core_ly} {
  error "macros_tp_buffers.tcl: $rows rows of macros do not fit the core height"
}

# Track grids of the pin layer (M4, horizontal) and the layers above and
# below it (M5, M3)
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
lassign [track_grid M3 x] m3_track_origin m3_track_step

proc snap_down {value origin step offset} {
  return [expr {$origin + $offset + floor(($value - $origin - $offset) / $step + 1e-6) * $step}]
}

proc on_grid {value origin step offset} {
  set phase [expr {fmod($value - $origin - $offset, $step)}]
  return [expr {min(abs($phase), $step - abs($phase)) < 1e-6}]
}

# A macro's pins end 24 nm short of its power stripes. Where an M5 track
# crosses the pins, the router drops its vias there and shorts them to the
# stripes, so every macro is shifted until the nearest M5 track runs 8 nm
# outside its pin edge, as in the decoder datapath.
set via_clearance 0.008

# The nearest M3 track must also run 35 nm outside the pin edge, one of the
# three places that the M5 condition leaves. Columns at either of the other
# two (11 or 23 nm) ended with 160 to 290 router faults at their pins, those
# at this one with 22 to 37.
set m3_clearance 0.035

# Halo of the common settings on every side, soft as the macro placer's
set halo [lindex $::env(MACRO_PLACE_HALO) 0]

# -----------------------------------------------------------------------------
# Placements
# -----------------------------------------------------------------------------

for {set buffer 0} {$buffer < $buffers} {incr buffer} {
  for {set bank 0} {$bank < $banks} {incr bank} {
    set column [expr {$buffer * $banks + $bank}]
    set left [expr {$core_lx + $channel + $column * ($width + $channel)}]
    set left [snap_down $left $via_track_origin $via_track_step $via_clearance]
    set steps 0
    while {![on_grid $left $m3_track_origin $m3_track_step $m3_clearance]} {
      set left [expr {$left - $via_track_step}]
      if {[incr steps] > 10} {
        error "macros_tp_buffers.tcl: no column edge fits the M3 and M5 track grids"
      }
    }
    for {set row 0} {$row < $rows} {incr row} {
      set inst $macro($buffer,$bank,$row)
      set bottom [snap_down [expr {$core_ly + $row * ($height + $gap)}] \
                    $pin_track_origin $pin_track_step [expr {-$pin_track_origin}]]
      place_macro -macro_name [$inst getName] -location [list $left $bottom] \
        -orientation R0 -exact
      $inst setPlacementStatus FIRM

      set box [$inst getBBox]
      set lx [expr {max($core_lx, [$box xMin] / double($dbu) - $halo)}]
      set ly [expr {max($core_ly, [$box yMin] / double($dbu) - $halo)}]
      set ux [expr {min($core_ux, [$box xMax] / double($dbu) + $halo)}]
      set uy [expr {min($core_uy, [$box yMax] / double($dbu) + $halo)}]
      create_blockage -soft -region [list $lx $ly $ux $uy]
      puts [format "macro buffer %d bank %d row %d at %.3f %.3f" $buffer $bank $row $left $bottom]
    }
  }
}
