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
set display_inputs [get_ports {display_rst_n display_vsync display_line[*]}]
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n display_clk}]]
set data_inputs [delete_from_list $data_inputs $display_inputs]

set_input_delay -clock clk -max $port_max_delay $data_inputs
set_input_delay -clock clk -min $port_min_delay $data_inputs
set_output_delay -clock clk -max $port_max_delay [all_outputs]
set_output_delay -clock clk -min $port_min_delay [all_outputs]

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# DISPLAY CLOCK
# The display controller's pixel clock, unrelated to clk. It is constrained at
# 250 MHz, the fastest display clock the engine supports, above the 222.75 MHz of
# 1080p at 90 Hz.
set display_clock_period 4000
create_clock -name display_clk -period $display_clock_period [get_ports display_clk]

# CROSSINGS
# The handshake's data, request and acknowledge reach the other domain within one
# period of the receiving clock. A clock group would take priority over these
# limits and leave the holding register untimed, so the clocks are not grouped.
# Hold checks between unrelated clocks mean nothing and are removed.
set_max_delay $clock_period -from [get_clocks display_clk] -to [get_clocks clk]
set_max_delay $display_clock_period -from [get_clocks clk] -to [get_clocks display_clk]
set_false_path -hold -from [get_clocks display_clk] -to [get_clocks clk]
set_false_path -hold -from [get_clocks clk] -to [get_clocks display_clk]

# DISPLAY PORTS
set_input_delay -clock display_clk -max [expr {0.30 * $display_clock_period}] $display_inputs
set_input_delay -clock display_clk -min $port_min_delay $display_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $display_inputs
