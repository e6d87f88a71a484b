[tasks]
prove
prove_deep
cover

[options]
prove: mode prove
prove: depth 4
prove_deep: mode prove
prove_deep: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
~prove_deep: read_slang -I . atw_fifo.v atw_ram_1r1w.v fakeregfile_64x64.v atw_ldc_cache_queue.v atw_ldc_cache_queue_formal.sv --top atw_ldc_cache_queue_formal
prove_deep: read_slang -I . -G DEPTH=8 atw_fifo.v atw_ram_1r1w.v fakeregfile_64x64.v atw_ldc_cache_queue.v atw_ldc_cache_queue_formal.sv --top atw_ldc_cache_queue_formal
prep -top atw_ldc_cache_queue_formal
memory_map
opt -fast
setundef -anyseq

[files]
rtl/atw_fifo.v
rtl/atw_ram_1r1w.v
rtl/macros/fakeregfile_64x64.v
rtl/atw_ldc_cache_queue.v
dv/formal/atw_ldc_cache_queue_formal.sv
