# SYNTHESIS CONSTRAINTS
# Clocks, port budgets, drivers, loads and the crossings stay as in synthesis.
source [file join $::env(DESIGN_DIR) .. ldc_constraints.sdc]

# RESETS
# Each reset is timed as data in its own clock, with the budget of that clock's other inputs,
# once the reset trees exist.
set reset_input [get_ports rst_n]
set display_reset_input [get_ports display_rst_n]
set_input_delay -clock clk -max [expr {0.30 * $clock_period}] $reset_input
set_input_delay -clock clk -min $port_min_delay $reset_input
set_input_delay -clock display_clk -max [expr {0.30 * $display_clock_period}] $display_reset_input
set_input_delay -clock display_clk -min $port_min_delay $display_reset_input
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $reset_input $display_reset_input]

# Both resets are single unbuffered nets until placement builds their trees, and their delay
# there would steer placement for nothing, so their paths are cut until then. The clock tree
# step takes the cuts back before its repairs.
set_false_path -from $reset_input
set_false_path -from $display_reset_input
