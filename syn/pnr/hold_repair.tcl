# =============================================================================
# hold_repair.tcl : further hold repair after the clock tree
# =============================================================================

# The flow's hold repair stops once the buffers it adds reach a fifth of the
# cells. Where a build's short paths need more, this pass goes on to the
# common hold margin under the build's own cap (PNR_HOLD_BUFFERS, percent).
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent $::env(PNR_HOLD_BUFFERS) -verbose
detailed_placement
check_placement -verbose
