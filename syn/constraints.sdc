# CLOCK
# 425 MHz. Times are in picoseconds, the unit of the ASAP7 standard-cell Liberty files.
set clock_period 2353
create_clock -name clk -period $clock_period [get_ports clk]

# PORT DELAYS
# Every port is synchronous to clk and meets a flop or a short path in the SoC
# interconnect (AXI register slice, APB bridge, pose and display sources). We give
# the outside 30% of the period on both sides, so that each port keeps 70% of a
# cycle for its own logic. The minimum delay is the clock-to-output time of an
# ASAP7 flop with a short wire, which the layout checks for hold.
set port_max_delay [expr {0.30 * $clock_period}]
set port_min_delay 50

# rst_n drives the synchronous reset of every flop and stays unbuffered until
# placement, so before placement it gets no input delay and only data pins are
# timed. The layout constraints time it as data once the reset tree is built.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]

set_input_delay -clock clk -max $port_max_delay $data_inputs
set_input_delay -clock clk -min $port_min_delay $data_inputs
set_output_delay -clock clk -max $port_max_delay [all_outputs]
set_output_delay -clock clk -min $port_min_delay [all_outputs]

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
