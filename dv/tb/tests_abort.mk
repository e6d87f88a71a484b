# ERRORS, ABORT, RESETS AND PARAMETER RANGE
ABORT_TESTS := read_error_last_tile@1 read_error_last_tile@2 read_error_shared_line@1 \
	error_isolation@1 \
	abort_32_in_flight@1 soft_reset_traffic@1 rst_n_traffic@1 first_cycle_after_reset@1 \
	read_ids@1

# Frame-level tests on every parameter value; frame_small on the others runs from tests.mk
ABORT_TESTS += frame_small@1@r24 read_ids@1@r8 read_ids@1@r24 read_ids@1@r64 \
	read_error_line@1@w64 read_error_line@1@w256 split_8@1@c16 \
	abort_32_in_flight@1@r8 abort_32_in_flight@1@r64 abort_32_in_flight@1@w64 \
	read_error_shared_line@1@c64

# Throughput per build, reported beside the default build's target
ABORT_TESTS += params_throughput@1 params_throughput@1@w64 params_throughput@1@w256 \
	params_throughput@1@r8 params_throughput@1@r24 params_throughput@1@r64 \
	params_throughput@1@c16 params_throughput@1@c64

TEST_BUILD_r24 := MAX_READ_BURSTS=24

TESTS += $(ABORT_TESTS)

# tests.mk makes its rules from the list as it stood when it was read, so the entries and
# parameter sets added here get theirs now.
ABORT_BUILD_TAGS := $(filter-out $(TEST_BUILD_TAGS),\
	$(sort $(foreach entry,$(ABORT_TESTS),$(call entry_build,$(entry)))))
$(foreach tag,$(ABORT_BUILD_TAGS),$(eval $(call test_build_rule,$(tag))))
TEST_BUILD_TAGS += $(ABORT_BUILD_TAGS)
ABORT_SPECIAL_ENTRIES := $(filter-out $(TEST_SPECIAL_ENTRIES),\
	$(foreach entry,$(ABORT_TESTS),$(if $(call entry_build,$(entry)),$(entry))))
$(foreach entry,$(ABORT_SPECIAL_ENTRIES),$(eval $(call test_entry_rule,$(entry))))
TEST_SPECIAL_ENTRIES += $(ABORT_SPECIAL_ENTRIES)
