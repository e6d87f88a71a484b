rtl/chk/atw_fifo_chk.sv
rtl/chk/atw_skid_chk.sv
rtl/chk/atw_ram_1r1w_chk.sv
rtl/chk/atw_ldc_regs_chk.sv
rtl/chk/atw_ldc_frame_chk.sv
rtl/chk/atw_ldc_vsync_sync_chk.sv
rtl/chk/atw_ldc_mesh_chk.sv
rtl/chk/atw_ldc_cache_chk.sv
rtl/chk/atw_ldc_cache_twins_chk.sv
rtl/chk/atw_ldc_fetch_chk.sv
rtl/chk/atw_ldc_filter_chk.sv
rtl/chk/atw_ldc_async_fifo_chk.sv
rtl/chk/atw_ldc_out_chk.sv
rtl/chk/atw_ldc_top_chk.sv
rtl/chk/atw_ldc_top_video_chk.sv
rtl/chk/atw_ldc_top_links_chk.sv
rtl/chk/atw_ldc_control_cover_chk.sv
rtl/chk/atw_ldc_cache_cover_chk.sv
rtl/chk/atw_ldc_fetch_cover_chk.sv
