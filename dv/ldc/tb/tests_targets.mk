# STREAM AND DISPLAY CLOCK
LDC_TESTS += backpressure_line@1 backpressure_vsync@1 backpressure_vsync@2 \
	clock_slow@1 clock_equal@1 clock_equal@2 clock_fast@1

# TARGETS
LDC_TESTS += target_throughput@1 target_panel_1080p90@1 target_mesh_latency@1 \
	target_mesh_latency@2
