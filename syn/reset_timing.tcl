# Reset timing after placement

# Time the reset input once placement has buffered its net. It comes from a reset
# synchronizer on the same clock tree, so it is timed like the other inputs.
set reset_period [get_property [get_clocks core_clock] period]
set_input_delay -max [expr {0.30 * $reset_period}] -clock port_clock [get_ports rst_ni]
set_input_delay -min [expr {0.02 * $reset_period}] -clock port_clock [get_ports rst_ni]

# Time each corner in a mode of its own from here on
source [file join [file dirname [info script]] corners.tcl]
