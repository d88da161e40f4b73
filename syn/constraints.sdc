# Slice clock and port delays

set clock_period 2604
create_clock -name core_clock -period $clock_period [get_ports clk_i]

# Port budgets as shares of the period
set input_max [expr {0.30 * $clock_period}]
set input_min [expr {0.02 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min 0

# Time data pins only; the reset is timed after placement, once it is buffered
set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_ni]]
set_input_delay -max $input_max -clock core_clock $data_inputs
set_input_delay -min $input_min -clock core_clock $data_inputs
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]
