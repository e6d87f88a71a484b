# atw_ldc_mesh_rows with AXI_DATA_WIDTH 64, the ring RAM and the cell FIFO cut.
# k-induction at depth 2.
[options]
mode prove
depth 2

[engines]
smtbmc boolector

[script]
read_slang -I . atw_ldc_defines.vh atw_ldc_mesh_rows.v atw_ldc_mesh_rows_mutant.v atw_ram_sp_cut.sv atw_fifo_cut.sv l17_miter.sv --top l17_miter
prep -top l17_miter
memory_map
opt -fast

[files]
gold/atw_ldc_defines.vh
gold/atw_ldc_mesh_rows.v
atw_ldc_mesh_rows_mutant.v
dv/mutants/miter/atw_ram_sp_cut.sv
dv/mutants/miter/atw_fifo_cut.sv
dv/mutants/miter/l17_miter.sv
