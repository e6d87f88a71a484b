rtl/chk/atw_fifo_chk.sv
rtl/chk/atw_skid_chk.sv
rtl/chk/atw_ram_1r1w_chk.sv
