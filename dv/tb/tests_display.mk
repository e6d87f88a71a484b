# DISPLAY TIMING CROSSING
TESTS += display_unrelated_clocks@1 display_unrelated_clocks@2 display_reset_alone@1 \
	display_reset_alone@2 display_line_511_512@1
