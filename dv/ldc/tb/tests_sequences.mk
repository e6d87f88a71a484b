# CONTROL SEQUENCES AT THEIR EDGES
# ENABLE low at a vsync, ABORT and SOFT_RESET around the frame start, in a drain and as a soft
# reset ends, a second vsync in a drain, and drains at a mesh cell row
LDC_TESTS += vsync_enable_low@1 vsync_enable_low@2 abort_frame_start@1 soft_reset_frame_start@1 \
	abort_in_cut_drain@1 abort_in_cut_drain@2 soft_reset_in_cut_drain@1 ctrl_in_abort_drain@1 \
	soft_reset_then_abort@1 soft_reset_then_soft_reset@1 vsync_in_cut_drain@1 \
	vsync_in_cut_drain@2 vsync_in_abort_drain@1 abort_mesh_row@1 cut_mesh_row@1
