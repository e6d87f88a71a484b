[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -I . atw_fifo.v atw_ram_1r1w.v fakeregfile_64x64.v atw_tcache_queue.v atw_tcache_queue_formal.sv --top atw_tcache_queue_formal
prep -top atw_tcache_queue_formal
memory_map
opt -fast
setundef -anyseq

[files]
rtl/atw_fifo.v
rtl/atw_ram_1r1w.v
rtl/macros/fakeregfile_64x64.v
rtl/atw_tcache_queue.v
dv/formal/atw_tcache_queue_formal.sv
