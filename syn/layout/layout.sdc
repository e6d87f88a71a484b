# SYNTHESIS CONSTRAINTS
# Clocks, port budgets, drivers, loads and the display crossing stay as in synthesis.
source [file join $::env(DESIGN_DIR) .. constraints.sdc]

# RESET
# rst_n is timed as data, with the budget of the other inputs, once the reset tree exists.
set reset_input [get_ports rst_n]
set_input_delay -clock clk -max $port_max_delay $reset_input
set_input_delay -clock clk -min $port_min_delay $reset_input
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $reset_input

# rst_n is one unbuffered net until placement builds its tree, and its delay there would
# steer placement for nothing, so its paths are cut until then. The clock tree step takes
# the cut back before its repairs.
set_false_path -from $reset_input
