# One 360 MHz clock for the datapath, AXI, APB and IMU ports. Times in picoseconds.
set clock_period 2778
create_clock -name core_clk -period $clock_period [get_ports i_clk]

# Jitter and skew before the tree take 50 ps of setup. Hold is checked on one edge, where
# jitter cancels, and the tree's skew is timed after it, so hold keeps 10 ps.
set_clock_uncertainty -setup 50 [get_clocks core_clk]
set_clock_uncertainty -hold 10 [get_clocks core_clk]

# Port delays are taken against a virtual copy of the clock. Layout gives it the arrival of the
# clock at the registers as latency, because the neighbouring units' registers sit on the same
# tree. Against the ideal clock, every input of a unit laid out alone would need about 150 ps
# of hold buffers at the fast corner.
create_clock -name core_vclk -period $clock_period
set_clock_uncertainty -setup 50 [get_clocks core_vclk]
set_clock_uncertainty -hold 10 [get_clocks core_vclk]

# Ports are registered at the neighbouring blocks, which leave 40% of the period to us
# at the slow corner and hold their data 20 ps past the edge at the fast one.
set data_inputs  [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]
set input_max    [expr {0.6 * $clock_period}]
set output_max   [expr {0.6 * $clock_period}]
set_input_delay  -clock core_vclk -max $input_max $data_inputs
set_input_delay  -clock core_vclk -min 20 $data_inputs
set_output_delay -clock core_vclk -max $output_max [all_outputs]
set_output_delay -clock core_vclk -min -20 [all_outputs]

# The reset is synchronized inside and is timed as a data input.
set_input_delay  -clock core_vclk -max $input_max [get_ports i_rst_n]
set_input_delay  -clock core_vclk -min 20 [get_ports i_rst_n]

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# The scheduler drives the drop and frame-start pulses straight from registers, so a unit
# built alone sees them early in the cycle. Units withdraw work in the cycle of such a pulse,
# which puts a few gates between these inputs and some outputs.
set register_inputs [get_ports -quiet {i_stream_drop* i_frame_start*}]
if {[llength $register_inputs] > 0} {
  set_input_delay -clock core_vclk -max [expr {0.2 * $clock_period}] $register_inputs
}
