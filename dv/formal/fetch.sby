[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -I . atw_defines.vh atw_fifo.v atw_skid.v atw_fetch.v atw_fetch_formal.sv --top atw_fetch_formal
prep -top atw_fetch_formal
memory_map
opt -fast

[files]
rtl/atw_defines.vh
rtl/atw_fifo.v
rtl/atw_skid.v
rtl/atw_fetch.v
dv/formal/atw_fetch_formal.sv
