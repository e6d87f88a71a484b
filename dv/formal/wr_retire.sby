[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 14

[engines]
prove: smtbmc --syn bitwuzla
cover: smtbmc yices

[script]
read_slang -I . atw_defines.vh atw_fifo.v atw_wr_retire.v atw_wr_retire_formal.sv --top atw_wr_retire_formal
prep -top atw_wr_retire_formal
memory_map
opt -fast

[files]
rtl/atw_defines.vh
rtl/atw_fifo.v
rtl/atw_wr_retire.v
dv/formal/atw_wr_retire_formal.sv
