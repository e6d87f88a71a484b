[options]
mode prove
depth 2

[engines]
smtbmc boolector

[script]
read_slang -I . atw_defines.vh atw_setup_grid.v atw_setup_grid_mutant.v atw_fifo.v atw_project_cut.sv m08_miter.sv --top m08_miter
prep -top m08_miter
memory_map
opt -fast

[files]
gold/atw_defines.vh
gold/atw_setup_grid.v
atw_setup_grid_mutant.v
gold/atw_fifo.v
dv/mutants/miter/atw_project_cut.sv
dv/mutants/miter/m08_miter.sv
