# STREAM AND DISPLAY CLOCK
LDC_TESTS += backpressure_line@1 backpressure_vsync@1 backpressure_vsync@2 \
	clock_slow@1 clock_equal@1 clock_equal@2 clock_fast@1

# TARGETS
LDC_TESTS += target_throughput@1 target_panel_1080p90@1 target_mesh_latency@1 \
	target_mesh_latency@2

# THROUGHPUT AT THE EDGE OF THE CACHE WINDOW
# One whole 1920x1080 frame on each value of CACHE_ROWS, on builds the main list makes
LDC_ENVELOPE_FRAMES := envelope_throughput@1 envelope_throughput@1@c8 envelope_throughput@1@c32
LDC_TESTS += $(LDC_ENVELOPE_FRAMES)
$(addprefix %/,$(addsuffix .result,$(LDC_ENVELOPE_FRAMES))): LDC_TEST_TIMEOUT = 1200
