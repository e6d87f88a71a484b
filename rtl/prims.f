rtl/atw_fifo.v
rtl/atw_skid.v
rtl/atw_ram_sp.v
rtl/atw_ram_1r1w.v
