[tasks]
prove
prove_wide
cover

[options]
prove: mode prove
prove: depth 1
prove_wide: mode prove
prove_wide: depth 1
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
prove_wide: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -I . atw_ldc_defines.vh atw_fifo.v atw_ldc_fetch.v atw_ldc_fetch_formal.sv --top atw_ldc_fetch_formal
prove_wide: read_slang -I . atw_ldc_defines.vh atw_fifo.v atw_ldc_fetch.v atw_ldc_fetch_formal.sv --top atw_ldc_fetch_formal -G AXI_ADDR_WIDTH=40
cover: read_slang -I . atw_ldc_defines.vh atw_fifo.v atw_ldc_fetch.v atw_ldc_fetch_formal.sv --top atw_ldc_fetch_formal
prep -top atw_ldc_fetch_formal
memory_map
opt -fast

[files]
rtl/atw_ldc_defines.vh
rtl/atw_fifo.v
rtl/atw_ldc_fetch.v
dv/formal/atw_ldc_fetch_model.svh
dv/formal/atw_ldc_fetch_formal.sv
