[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 32

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -I . atw_ldc_defines.vh atw_fifo.v atw_ldc_fetch.v atw_ldc_frame.v atw_ldc_abort_formal.sv --top atw_ldc_abort_formal
prep -top atw_ldc_abort_formal
memory_map
opt -fast

[files]
rtl/atw_ldc_defines.vh
rtl/atw_fifo.v
rtl/atw_ldc_fetch.v
rtl/atw_ldc_frame.v
dv/formal/atw_ldc_fetch_model.svh
dv/formal/atw_ldc_abort_formal.sv
