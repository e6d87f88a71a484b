+incdir+rtl
rtl/atw_fifo.v
rtl/atw_skid.v
rtl/atw_ram_sp.v
rtl/atw_ram_1r1w.v
rtl/atw_sync.v
rtl/atw_display_sync.v
rtl/atw_regs_config.v
rtl/atw_regs_check.v
rtl/atw_regs.v
rtl/atw_sched_pose.v
rtl/atw_sched.v
rtl/atw_sf_mul.v
rtl/atw_sf_add.v
rtl/atw_setup_math_rom.v
rtl/atw_setup_math.v
rtl/atw_setup_plane.v
rtl/atw_recip_table.v
rtl/atw_project.v
rtl/atw_setup_grid.v
rtl/atw_setup.v
rtl/atw_warp_walk.v
rtl/atw_warp.v
rtl/atw_tcache_tag.v
rtl/atw_tcache_queue.v
rtl/atw_tcache_data.v
rtl/atw_tcache.v
rtl/atw_fetch.v
rtl/atw_filter.v
rtl/atw_wr_assemble.v
rtl/atw_wr_axi.v
rtl/atw_wr_retire.v
rtl/atw_wr.v
rtl/atw_top.v
