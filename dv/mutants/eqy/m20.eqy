[gold]
read_verilog -sv -I gold gold/atw_setup_grid.v
read_verilog -sv -lib -I gold gold/atw_project.v gold/atw_fifo.v
prep -top atw_setup_grid
memory_map
opt_clean

[gate]
read_verilog -sv -I rtl rtl/atw_setup_grid.v
read_verilog -sv -lib -I rtl rtl/atw_project.v rtl/atw_fifo.v
prep -top atw_setup_grid
memory_map
opt_clean

[strategy sat]
use sat
depth 2
