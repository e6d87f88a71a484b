[tasks]
list
life
cover

[options]
list: mode prove
list: depth 1
life: mode prove
life: depth 1
cover: mode cover
cover: depth 16

[engines]
list: smtbmc bitwuzla
life: smtbmc yices
cover: smtbmc yices

[script]
list: read_slang -I . -G PROVE_LIFE=0 atw_ldc_cache_fill.v atw_ldc_cache_fill_formal.sv --top atw_ldc_cache_fill_formal
life: read_slang -I . -G PROVE_LIST=0 atw_ldc_cache_fill.v atw_ldc_cache_fill_formal.sv --top atw_ldc_cache_fill_formal
cover: read_slang -I . atw_ldc_cache_fill.v atw_ldc_cache_fill_formal.sv --top atw_ldc_cache_fill_formal
prep -top atw_ldc_cache_fill_formal
memory_map
opt -fast

[files]
rtl/atw_ldc_cache_fill.v
dv/formal/atw_ldc_cache_fill_formal.sv
