# atw_ldc_filter has no parameters. k-induction at depth 2.
[options]
mode prove
depth 2

[engines]
smtbmc boolector

[script]
read_slang -I . atw_ldc_defines.vh atw_ldc_filter.v atw_ldc_filter_mutant.v atw_skid.v l27_miter.sv --top l27_miter
prep -top l27_miter
memory_map
opt -fast

[files]
gold/atw_ldc_defines.vh
gold/atw_ldc_filter.v
atw_ldc_filter_mutant.v
gold/atw_skid.v
dv/mutants/miter/l27_miter.sv
