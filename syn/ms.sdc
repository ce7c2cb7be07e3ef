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

# The virtual clock has one early and one late latency for both corners,
# the early one from the fast tree and the late one from the slow tree, so
# after the clock tree a unit would miss hold on its inputs at WC and on its
# outputs at BC by the difference between the corners. Layout therefore sets
# MS_PORT_REFERENCE, and the port delays then count from the arrival of clk
# at one of the unit's own registers, which is timed at each corner.
# Synthesis keeps the virtual clock.
set port_clock_args [list -clock clk_ports]
if {![info exists ms_before_placement] && [info exists ::env(MS_PORT_REFERENCE)]
    && $::env(MS_PORT_REFERENCE) ne ""} {
  set port_candidates {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    lappend port_candidates [list [get_full_name $pin] $pin]
  }
  set port_reference [lindex [lsort -index 0 $port_candidates] 0 1]
  set port_clock_args [list -clock clk -reference_pin $port_reference]
}

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------
# A net between two units leaves the driver at its output budget and must
# reach the receiver's registers within the receiver's input budget, with a
# wire allowance between them. The driver's output delay and the receiver's
# input delay therefore add up to the period plus the wire allowance, so two
# units that meet alone also meet when joined. A unit output normally leaves
# a register or a RAM macro and keeps 20% of the period inside its unit. An
# output formed by logic is listed below with its own output fraction, and
# the unit that receives it takes the remainder as its input fraction.
set wire_fraction        0.10
set unit_output_fraction 0.80
set unit_input_fraction  [expr {1.0 + $wire_fraction - $unit_output_fraction}]

# Outputs formed by logic: port name and output fraction. Each name is the
# same port on the driving and the receiving unit. The reason for each is
# given in the Results document, section Port Budgets. A port that leaves a
# register is never listed.
set logic_output_fraction {
  jobq_ring_abort_done 0.50
  jobq_start_status    0.55
  jobq_slot_kill       0.55
  jobq_slot_free       0.50
  jobq_ring_done_irq   0.50
  jobq_cmpl_err_valid  0.58
  jobq_cmpl_err_resp   0.60
  llr_apri_busy        0.75
  rot_vec_rd_en        0.40
  rot_q_rd_en          0.40
  rot_apri_next        0.45
}

# The block's own ports face the SoC's AXI4 interconnect, its APB bridge, the
# decoder and the interrupt controller, which register their side. Each side
# gets 30% of the period and the top-level route the remaining 40%.
set block_port_patterns {apb_* axi_* apri_t* extr_t* irq}
set block_port_fraction 0.30

set port_load 2.0

proc ms_port_delays {ports fraction_in fraction_out} {
  global clock_period port_clock_args
  set inputs  {}
  set outputs {}
  foreach port $ports {
    if {[string match in* [get_property $port direction]]} {
      lappend inputs $port
    } else {
      lappend outputs $port
    }
  }
  if {[llength $inputs] > 0} {
    set_input_delay {*}$port_clock_args -max [expr {$fraction_in * $clock_period}] $inputs
    set_input_delay {*}$port_clock_args -min 0 $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay {*}$port_clock_args -max [expr {$fraction_out * $clock_period}] $outputs
    set_output_delay {*}$port_clock_args -min 0 $outputs
  }
}

# Unit default
set_input_delay  {*}$port_clock_args -max [expr {$unit_input_fraction * $clock_period}] [all_inputs -no_clocks]
set_input_delay  {*}$port_clock_args -min 0 [all_inputs -no_clocks]
set_output_delay {*}$port_clock_args -max [expr {$unit_output_fraction * $clock_period}] [all_outputs]
set_output_delay {*}$port_clock_args -min 0 [all_outputs]

# Outputs formed by logic, on both sides of the net
foreach {name fraction} $logic_output_fraction {
  set ports [get_ports -quiet $name]
  if {[llength $ports] > 0} {
    ms_port_delays $ports [expr {1.0 + $wire_fraction - $fraction}] $fraction
  }
}

# Block ports
foreach pattern $block_port_patterns {
  set ports [get_ports -quiet $pattern]
  if {[llength $ports] > 0} {
    ms_port_delays $ports $block_port_fraction $block_port_fraction
  }
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load $port_load [all_outputs]

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
# The block's rst_n asserts asynchronously and is released through the
# block's own two-register synchronizer, so that port has no timing relation
# to clk and is a false path. Every unit takes the synchronizer's register on
# its rst_n port, so there rst_n is a register-launched input under the unit
# input budget, and layout checks its recovery and removal at every
# asynchronous pin once the reset is buffered.
set block_top [expr {[llength [get_ports -quiet apb_psel]] > 0 &&
                     [llength [get_ports -quiet axi_arvalid]] > 0}]
if {$block_top} {
  set_false_path -from [get_ports rst_n]
}

# Before placement the synchronized reset is one unbuffered net to every
# register, so its recovery time is meaningless there. Synthesis sets
# ms_before_placement, and only data pins are timed.
if {[info exists ms_before_placement] && $ms_before_placement} {
  set_false_path -to [all_registers -async_pins]
}
