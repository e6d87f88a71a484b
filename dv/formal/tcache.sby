[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
read_slang -I . atw_defines.vh atw_fifo.v atw_skid.v atw_tcache_tag.v atw_tcache_data.v atw_tcache.v atw_tcache_formal_stubs.sv atw_tcache_formal.sv --top atw_tcache_formal
prep -top atw_tcache_formal
memory_map
opt -fast

[files]
rtl/atw_defines.vh
rtl/atw_fifo.v
rtl/atw_skid.v
rtl/atw_tcache_tag.v
rtl/atw_tcache_data.v
rtl/atw_tcache.v
dv/formal/atw_tcache_formal_stubs.sv
dv/formal/atw_tcache_formal.sv
