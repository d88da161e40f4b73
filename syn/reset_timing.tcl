# Reset timing after placement

# Time the reset input once placement has buffered its net
set reset_max [expr {0.30 * [get_property [get_clocks core_clock] period]}]
set reset_min [expr {0.02 * [get_property [get_clocks core_clock] period]}]
set_input_delay -max $reset_max -clock core_clock [get_ports rst_ni]
set_input_delay -min $reset_min -clock core_clock [get_ports rst_ni]
