# Link clock and port delays

set clock_period 2604
create_clock -name core_clock -period $clock_period [get_ports clk_i]

# Port delays are given against a copy of the clock at the registers on the far side: the ring
# stops of the two slices the link joins, the PHY adapter and the register bus. They sit on the
# same clock tree as the link, so the copy takes the latency of the link's own tree once it is
# built.
create_clock -name port_clock -period $clock_period

# Port budgets as shares of the period, as in the slice
set input_max [expr {0.30 * $clock_period}]
set input_min [expr {0.02 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min 0

# Ring ports are split 20 to 80, as the slice's are. The beat from the sending stop leaves
# straight from its lane register, and the beat handed to the next stop must leave straight
# from the receiver's output register, because that stop offers it to its pipeline in the cycle
# it arrives.
set ring_input_max [expr {0.20 * $clock_period}]
set ring_output_max [expr {0.80 * $clock_period}]

# The beat comes from a slice's ring output, which may change at the clock edge (minimum output
# delay 0), so the ring input's minimum delay is 0 as well.
set ring_input_min 0

# Sort the ports
set ring_inputs [get_ports ring_tx_beat_i*]
set ring_outputs [get_ports ring_rx_beat_o*]
set other_inputs [get_ports {link_id_i* phy_*_i* apb_*_i*}]
set other_outputs [get_ports {phy_*_o* apb_*_o* irq_o link_up_o}]

# Data inputs and outputs; the reset is timed after placement, once it is buffered
set_input_delay -max $input_max -clock port_clock $other_inputs
set_input_delay -min $input_min -clock port_clock $other_inputs
set_input_delay -max $ring_input_max -clock port_clock $ring_inputs
set_input_delay -min $ring_input_min -clock port_clock $ring_inputs
set_output_delay -max $output_max -clock port_clock $other_outputs
set_output_delay -min $output_min -clock port_clock $other_outputs
set_output_delay -max $ring_output_max -clock port_clock $ring_outputs
set_output_delay -min $output_min -clock port_clock $ring_outputs
