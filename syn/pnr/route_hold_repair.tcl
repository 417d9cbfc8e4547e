# =============================================================================
# route_hold_repair.tcl : hold repair on extracted wires after routing
# =============================================================================

# Global routes make long nets slower than extraction finds them, so a hold
# path that leans on such a net (a register driving a macro's address pin)
# can end short of the margin at the fast corner. This pass
# times the routed design on extracted parasitics, adds the missing hold
# cells and routes them.

# -----------------------------------------------------------------------------
# Extraction
# -----------------------------------------------------------------------------

proc route_hold_extract {} {
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  set spef $::env(RESULTS_DIR)/5_2_route_hold.spef
  write_spef $spef
  read_spef $spef
  file delete $spef
}

# -----------------------------------------------------------------------------
# Rounds of repair and routing
# -----------------------------------------------------------------------------

# The cells added in a round are timed on estimated wires until they are
# routed, so a round may end a few picoseconds short and another follows.
set margin $::env(PNR_ROUTE_HOLD_MARGIN)
set cap {}
if {[info exists ::env(PNR_HOLD_BUFFERS)]} {
  set cap [list -max_buffer_percent $::env(PNR_HOLD_BUFFERS)]
}
route_hold_extract
for {set round 1} {$round <= 3} {incr round} {
  set slack [worst_slack -min]
  puts [format "route hold repair: round %d, worst hold slack %.2f" $round $slack]
  if {$slack >= $margin} {
    break
  }

  global_route -start_incremental
  repair_timing -hold -hold_margin $margin {*}$cap -verbose
  detailed_placement
  global_route -end_incremental
  check_placement -verbose

  detailed_route -output_drc $::env(REPORTS_DIR)/5_route_hold_drc.rpt \
    -droute_end_iter $::env(DETAILED_ROUTE_END_ITERATION) -verbose 1
  route_hold_extract
}
puts [format "route hold repair: worst hold slack %.2f" [worst_slack -min]]
