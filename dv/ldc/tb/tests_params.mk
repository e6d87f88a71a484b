# PARAMETER RANGE
# The target lens profile at 1920x1080 on every build but the default, with its throughput beside
# the specification's bounds; the highest buffers of each address width; and misses beyond the
# fill entries at MAX_READ_BURSTS 8.
LDC_PARAMS_FRAMES := lens_throughput@1@w64 lens_throughput@1@w256 lens_throughput@1@r8 \
	lens_throughput@1@r24 lens_throughput@1@r64 lens_throughput@1@c8 lens_throughput@1@c32

LDC_TESTS += $(LDC_PARAMS_FRAMES) high_addresses@1@a32 high_addresses@1@a64 \
	r8_twelve_miss@1@r8 r8_free_entries@1@r8

LDC_TEST_BUILD_r24 := MAX_READ_BURSTS=24
LDC_TEST_BUILD_a32 := AXI_ADDR_WIDTH=32
LDC_TEST_BUILD_a64 := AXI_ADDR_WIDTH=64

# A whole frame at 1920x1080 takes over 250 s of simulation, more on the slower builds
$(addprefix %/,$(addsuffix .result,$(LDC_PARAMS_FRAMES))): LDC_TEST_TIMEOUT = 1200
