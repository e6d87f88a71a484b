rtl/chk/atw_fifo_chk.sv
rtl/chk/atw_skid_chk.sv
rtl/chk/atw_ram_1r1w_chk.sv
rtl/chk/atw_axi_chk.sv
rtl/chk/atw_fetch_chk.sv
rtl/chk/atw_filter_chk.sv
rtl/chk/atw_regs_chk.sv
rtl/chk/atw_sched_chk.sv
rtl/chk/atw_setup_chk.sv
rtl/chk/atw_setup_grid_chk.sv
rtl/chk/atw_setup_math_chk.sv
rtl/chk/atw_tcache_chk.sv
rtl/chk/atw_warp_chk.sv
rtl/chk/atw_wr_chk.sv
rtl/chk/atw_wr_retire_twins_chk.sv
rtl/chk/atw_tcache_twins_chk.sv
rtl/chk/atw_invariants_chk.sv
rtl/chk/atw_display_sync_chk.sv
rtl/chk/atw_tcache_cover_chk.sv
rtl/chk/atw_fetch_cover_chk.sv
rtl/chk/atw_wr_cover_chk.sv
rtl/chk/atw_setup_cover_chk.sv
rtl/chk/atw_control_cover_chk.sv
