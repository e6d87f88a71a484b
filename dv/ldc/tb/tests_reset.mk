# ABORT, SOFT RESET AND RESETS
# The abort also runs with the smallest and largest read bound, on builds the main list makes.
LDC_TESTS += abort_idle@1 abort_in_flight@1 abort_in_flight@2 soft_reset_traffic@1 \
	reset_clk_alone@1 reset_display_alone@1 reset_display_alone@2 reset_both@1 \
	abort_in_flight@1@r8 abort_in_flight@1@r64
# One-cycle pulses of each reset in traffic, on a slow, an equal and a fast display clock
LDC_TESTS += reset_pulse_clk_slow@1 reset_pulse_clk_equal@1 reset_pulse_clk_equal@2 \
	reset_pulse_clk_fast@1 reset_pulse_display_slow@1 reset_pulse_display_equal@1 \
	reset_pulse_display_equal@2 reset_pulse_display_fast@1
