# RESET TIMING
unset_path_exceptions -from [get_ports {rst_n display_rst_n}]
