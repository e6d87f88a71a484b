# ABORT, SOFT RESET AND RESETS
# The abort also runs with the smallest and largest read bound, on builds the main list makes.
LDC_TESTS += abort_idle@1 abort_in_flight@1 abort_in_flight@2 soft_reset_traffic@1 \
	reset_clk_alone@1 reset_display_alone@1 reset_display_alone@2 reset_both@1 \
	abort_in_flight@1@r8 abort_in_flight@1@r64
# One-cycle pulses of each reset in traffic, on a slow, an equal and a fast display clock
LDC_TESTS += reset_pulse_clk_slow@1 reset_pulse_clk_equal@1 reset_pulse_clk_equal@2 \
	reset_pulse_clk_fast@1 reset_pulse_display_slow@1 reset_pulse_display_equal@1 \
	reset_pulse_display_equal@2 reset_pulse_display_fast@1
# One-cycle rst_n with TREADY held low across step B, and one-cycle display_rst_n with the clk
# side idle and a set pending, after an odd and an even number of vsyncs and with a vsync at
# each display edge around it
LDC_TESTS += reset_pulse_stall_slow@1 reset_pulse_stall_equal@1 reset_pulse_stall_fast@1 \
	reset_display_toggle_slow@1 reset_display_toggle_equal@1 reset_display_toggle_fast@1 \
	reset_display_vsync_slow@1 reset_display_vsync_equal@1 reset_display_vsync_equal@2 \
	reset_display_vsync_fast@1 reset_clk_vsync@1 reset_clk_vsync@2
# A vsync just before a two-cycle display_rst_n in a streaming frame, and one-cycle rst_n pulses
# in an abort and a soft reset with reads in flight
LDC_TESTS += reset_display_pending_vsync@1 reset_display_pending_vsync@2 \
	reset_pulse_in_drain@1 reset_pulse_in_drain@2
