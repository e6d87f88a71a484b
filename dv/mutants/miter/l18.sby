# atw_ldc_cache_tag with CACHE_ROWS 8 and MAX_READ_BURSTS 8, the directory banks cut.
# k-induction at depth 2.
[options]
mode prove
depth 2

[engines]
smtbmc boolector

[script]
read_slang -I . atw_ldc_defines.vh atw_ldc_cache_tag.v atw_ldc_cache_tag_mutant.v atw_ldc_cache_dir_cut.sv l18_miter.sv --top l18_miter
prep -top l18_miter
memory_map
opt -fast

[files]
gold/atw_ldc_defines.vh
gold/atw_ldc_cache_tag.v
atw_ldc_cache_tag_mutant.v
dv/mutants/miter/atw_ldc_cache_dir_cut.sv
dv/mutants/miter/l18_miter.sv
