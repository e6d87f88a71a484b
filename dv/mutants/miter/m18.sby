[options]
mode prove
depth 2

[engines]
smtbmc boolector

[script]
read_slang -I . atw_defines.vh atw_regs_config.v atw_regs_config_mutant.v atw_regs_check_cut.sv m18_miter.sv --top m18_miter
prep -top m18_miter
memory_map
opt -fast

[files]
gold/atw_defines.vh
gold/atw_regs_config.v
atw_regs_config_mutant.v
dv/mutants/miter/atw_regs_check_cut.sv
dv/mutants/miter/m18_miter.sv
