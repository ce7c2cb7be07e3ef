# ============================================================================
# ms.sdc : timing constraints of the block and its units
# ============================================================================

# Times are in the unit of the first Liberty file read, which is the
# picosecond for the ASAP7 cells. Loads are in femtofarads.

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clock_period      2083
set setup_uncertainty 50
set hold_uncertainty  10

create_clock -name clk -period $clock_period [get_ports clk]

# The neighbours of the block and of each unit are registered logic on the
# same clock tree. Port delays count from a virtual clock of the same period,
# which layout sets to the tree's arrival at the registers once the tree is
# built. Against the ideal clock every input would need hold buffers as long
# as the tree, and these then cost setup at the slow corner.
create_clock -name clk_ports -period $clock_period

set_clock_uncertainty -setup $setup_uncertainty [get_clocks {clk clk_ports}]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks {clk clk_ports}]

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------
# The neighbours get 30% of the period on each side
set input_delay_max  [expr {0.30 * $clock_period}]
set input_delay_min  0
set output_delay_max [expr {0.30 * $clock_period}]
set output_delay_min 0
set port_load        2.0

set_input_delay  -clock clk_ports -max $input_delay_max  [all_inputs -no_clocks]
set_input_delay  -clock clk_ports -min $input_delay_min  [all_inputs -no_clocks]
set_output_delay -clock clk_ports -max $output_delay_max [all_outputs]
set_output_delay -clock clk_ports -min $output_delay_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load $port_load [all_outputs]

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
# rst_n asserts asynchronously and is released through the block's own
# two-register synchronizer, so the port has no timing relation to clk and
# is a false path. The synchronized reset is timed to every register as a
# recovery and removal check once layout has buffered it.
set_false_path -from [get_ports rst_n]

# Before placement the synchronized reset is one unbuffered net to every
# register, so its recovery time is meaningless there. Synthesis sets
# ms_before_placement, and only data pins are timed.
if {[info exists ms_before_placement] && $ms_before_placement} {
  set_false_path -to [all_registers -async_pins]
}
