[gold]
read_verilog -sv -I gold gold/atw_setup_plane.v
read_verilog -sv -lib gold/atw_fifo.v
prep -top atw_setup_plane
memory_map
setundef -init -zero
rename -hide w:* x:* %d

[gate]
read_verilog -sv -I rtl rtl/atw_setup_plane.v
read_verilog -sv -lib rtl/atw_fifo.v
prep -top atw_setup_plane
memory_map
setundef -init -zero
rename -hide w:* x:* %d

[strategy pdr]
use sby
engine abc pdr
xprop off
timeout 300
