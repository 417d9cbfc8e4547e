# =============================================================================
# alm_pnr.sdc : clock and port timing for unit layouts
# =============================================================================

# ASAP7 libraries are in picoseconds. Every unit port faces another unit or a
# top-level port, so each side of a port gets 30 % of the period at most.
set clock_period 3125.0
set input_max    [expr {0.30 * $clock_period}]
set input_min    [expr {0.05 * $clock_period}]
set output_max   [expr {0.30 * $clock_period}]
set output_min   [expr {0.05 * $clock_period}]

# Insertion delay of the clock tree in a neighbouring unit
set io_latency   200.0

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50.0 [get_clocks clk]

# Ports are timed against a virtual clock that arrives as late as a clock
# tree, because the register on the far side of a port sits at the end of a
# tree like this unit's own. Against the ideal clock every input seemed to
# race the whole tree, and hold repair ran out of buffers on units that
# register the slot bus.
create_clock -name clk_io -period $clock_period
set_clock_latency -source $io_latency [get_clocks clk_io]
set_clock_uncertainty 50.0 [get_clocks clk_io]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------

set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk_io -max $input_max  $data_inputs
set_input_delay  -clock clk_io -min $input_min  $data_inputs
set_output_delay -clock clk_io -max $output_max [all_outputs]
set_output_delay -clock clk_io -min $output_min [all_outputs]

set_load 2.0 [all_outputs]
