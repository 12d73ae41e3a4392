# =============================================================================
# constraint.sdc : single 400 MHz clock, port delays
# =============================================================================

set clk_name       core_clock
set clk_port_name  clk_i
set clk_period     2500
set io_max_pct     0.30
set io_hold_pct    0.01

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

# Only the top's reset port is asynchronous: it enters through the reset
# synchronizer. Inside the top, every unit's rst_ni is that synchronizer's
# output, a signal of the clock, so a unit laid out alone times its reset
# release (recovery and removal) from its port like any other input.
set top_reset [expr {[info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) eq "dtq_top"}]
if {$top_reset} {
  set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_ni]]
} else {
  set data_inputs [all_inputs -no_clocks]
}

# Port delays are taken from the clock pin of one flip-flop of the block, not
# from the clock port. The neighbouring units sit on the same clock tree, so
# they launch and capture at its insertion delay. Referenced to the port, every
# input of a laid-out block fails hold by that delay once the tree is built.
set ref_pin ""
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    set ref_pin $pin
    break
  }
}
set port_ref [list -clock $clk_name]
if {$ref_pin ne ""} {
  lappend port_ref -reference_pin $ref_pin
}

# Setup: 30% of the period on each side of a port between two units.
# Hold: one budget for both sides of such a port. A unit's output must not
# change earlier than io_hold_pct of the period after the edge (minimum output
# delay of minus that), and a unit's input is credited with exactly that. The
# budget is kept below a flip-flop's clock-to-output delay at the fast corner
# (about 35 ps), so an output driven straight from a flip-flop needs no hold
# buffers.
set hold_budget [expr {$clk_period * $io_hold_pct}]
set_input_delay  -max [expr {$clk_period * $io_max_pct}] {*}$port_ref $data_inputs
set_input_delay  -min $hold_budget {*}$port_ref $data_inputs
set_output_delay -max [expr {$clk_period * $io_max_pct}] {*}$port_ref [all_outputs]
set_output_delay -min [expr {-$hold_budget}] {*}$port_ref [all_outputs]

if {$top_reset} {
  set_false_path -from [get_ports rst_ni]
}

# Fanout limit of a unit whose configuration sets one
if {[info exists ::env(MAX_FANOUT)]} {
  set_max_fanout $::env(MAX_FANOUT) [current_design]
}
