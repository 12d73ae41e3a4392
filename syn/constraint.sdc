# =============================================================================
# constraint.sdc : single 400 MHz clock, port delays
# =============================================================================

set clk_name       core_clock
set clk_port_name  clk_i
set clk_period     2500
set io_max_pct     0.30
set io_min_pct     0.05

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_ni]]

# Port delays, separate maximum and minimum
set_input_delay  -max [expr {$clk_period * $io_max_pct}] -clock $clk_name $data_inputs
set_input_delay  -min [expr {$clk_period * $io_min_pct}] -clock $clk_name $data_inputs
set_output_delay -max [expr {$clk_period * $io_max_pct}] -clock $clk_name [all_outputs]
set_output_delay -min [expr {$clk_period * $io_min_pct}] -clock $clk_name [all_outputs]

# The reset input is asynchronous and enters through the reset synchronizer
set_false_path -from [get_ports rst_ni]
