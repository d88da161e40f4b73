# Slice clock and port delays

set clock_period 2604
create_clock -name core_clock -period $clock_period [get_ports clk_i]

# Port delays are given against a copy of the clock at the registers on the far side. These
# are the ring stops of the neighbouring slices, the crossbar, the memory controller and the
# register bus, which sit on the same clock tree as this slice, so the copy takes the latency
# of this slice's own tree once it is built.
create_clock -name port_clock -period $clock_period

# Port budgets as shares of the period
set input_max [expr {0.30 * $clock_period}]
set input_min [expr {0.02 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min 0

# Ring links are split 20 to 80 instead. Every ring output leaves straight from a lane
# register, so a stop sees its ring inputs early in the cycle, and the receiving stop can
# offer a flit to the pipeline in the cycle it arrives. Both ends of a link are copies of this
# slice, so the two budgets add up to exactly one period.
set ring_input_max [expr {0.20 * $clock_period}]
set ring_output_max [expr {0.80 * $clock_period}]

# A ring input is driven by the ring output of another slice or of a link, which may change at
# the clock edge (minimum output delay 0), so its minimum input delay is 0 as well.
set ring_input_min 0

# Sort the ports
set ring_inputs [get_ports {ring_cw_*_i ring_ccw_*_i}]
set ring_outputs [get_ports {ring_cw_*_o ring_ccw_*_o}]
set other_inputs [get_ports {slice_id_i mem_ready_i xbar_*_i axi_*_i apb_*_i}]
set other_outputs [get_ports {xbar_*_o axi_*_o apb_*_o irq_o}]

# Data inputs and outputs; the reset is timed after placement, once it is buffered
set_input_delay -max $input_max -clock port_clock $other_inputs
set_input_delay -min $input_min -clock port_clock $other_inputs
set_input_delay -max $ring_input_max -clock port_clock $ring_inputs
set_input_delay -min $ring_input_min -clock port_clock $ring_inputs
set_output_delay -max $output_max -clock port_clock $other_outputs
set_output_delay -min $output_min -clock port_clock $other_outputs
set_output_delay -max $ring_output_max -clock port_clock $ring_outputs
set_output_delay -min $output_min -clock port_clock $ring_outputs
