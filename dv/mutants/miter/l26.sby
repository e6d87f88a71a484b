# atw_ldc_fetch with AXI_DATA_WIDTH 64, AXI_ADDR_WIDTH 40 and MAX_READ_BURSTS 8, both queues cut.
# k-induction at depth 2.
[options]
mode prove
depth 2

[engines]
smtbmc boolector

[script]
read_slang -I . atw_ldc_defines.vh atw_ldc_fetch.v atw_ldc_fetch_mutant.v atw_fifo_cut.sv l26_miter.sv --top l26_miter
prep -top l26_miter
memory_map
opt -fast

[files]
gold/atw_ldc_defines.vh
gold/atw_ldc_fetch.v
atw_ldc_fetch_mutant.v
dv/mutants/miter/atw_fifo_cut.sv
dv/mutants/miter/l26_miter.sv
