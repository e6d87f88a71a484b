# TOP-LEVEL TESTS
# An entry is NAME@SEED or NAME@SEED@BUILD, where BUILD names one of the parameter sets below
# and runs the test on that build of the testbench instead of the default one.
TESTS := smoke@1 smoke@2 \
	frame_small@1 frame_small@2 frame_small@3 frame_stale@1 frame_late@1 \
	frame_1080_band@1 \
	split_16@1 split_8@1 transparent@1 w_crossing@1 edge_1440@1 \
	read_error_line@1 read_error_line@2 read_error_plane@1 write_error@1 \
	late_b@1 late_b_random@1 \
	throughput@1 accuracy@1 \
	frame_small@1@w64 frame_small@1@w256 frame_small@1@r8 frame_small@1@r64 \
	frame_small@1@c16 frame_small@1@c64 \
	late_b@1@w64 late_b_random@1@w64

# PARAMETER SETS
TEST_BUILD_w64 := AXI_DATA_WIDTH=64
TEST_BUILD_w256 := AXI_DATA_WIDTH=256
TEST_BUILD_r8 := MAX_READ_BURSTS=8
TEST_BUILD_r64 := MAX_READ_BURSTS=64
TEST_BUILD_c16 := TCACHE_KB=16
TEST_BUILD_c64 := TCACHE_KB=64

# Tests whose run is followed by a check of the files they leave in their case folder
TEST_CASE_CHECK_accuracy = $(PYTHON) dv/scripts/compare_scipy.py

# RULES
# This file is read before the Makefile sets its own variables, so targets name the results
# folder from BUILD, and testbench paths are expanded only when a rule runs.
BUILD ?= build
TEST_RESULT_DIR = $(BUILD)/test/results
.SECONDEXPANSION:

entry_name = $(word 1,$(subst @, ,$(1)))
entry_seed = $(or $(word 2,$(subst @, ,$(1))),$(DEFAULT_SEED))
entry_build = $(word 3,$(subst @, ,$(1)))
build_param = $(or $(patsubst $(1)=%,%,$(filter $(1)=%,$(2))),$($(1)))
build_tb = $(BUILD)/tb/w$(call build_param,AXI_DATA_WIDTH,$(1))_r$(call build_param,MAX_READ_BURSTS,$(1))_c$(call build_param,TCACHE_KB,$(1))$(if $(filter 1,$(COVERAGE)),_cov)/Vatw_top
entry_tb = $(if $(call entry_build,$(1)),$(call build_tb,$(TEST_BUILD_$(call entry_build,$(1)))),$(TB))
entry_depends = $(if $(call entry_build,$(1)),testbench-$(call entry_build,$(1)),$(TB))

# One testbench per parameter set named in TESTS, each built by a make of its own. A build
# that fails leaves its entries to report the missing testbench.
TEST_BUILD_TAGS := $(sort $(foreach entry,$(TESTS),$(call entry_build,$(entry))))
define test_build_rule
.PHONY: testbench-$(1)
testbench-$(1):
	@$$(MAKE) --no-print-directory tb $$(TEST_BUILD_$(1)) || echo "testbench $(1) did not build"
endef
$(foreach tag,$(TEST_BUILD_TAGS),$(eval $(call test_build_rule,$(tag))))

# The verdict follows the pattern rule of the Makefile, and a case check must pass as well.
define test_entry_rule
$$(TEST_RESULT_DIR)/$(1).result: $$$$(call entry_depends,$(1))
	@mkdir -p $$(@D)
	@name=$$(call entry_name,$(1)); tb=$$(call entry_tb,$(1)); log=$$(@D)/$(1).log; \
	case=$$(abspath $$(@D))/$(1).case; rm -rf $$$$case; \
	if [ ! -x $$$$tb ]; then echo "FAIL $(1): testbench $$$$tb not built" >$$@; cat $$@; exit 0; fi; \
	timeout $$(TEST_TIMEOUT) $$$$tb --test $$$$name --seed $$(call entry_seed,$(1)) \
	  $$(TEST_ARGS_$$(call entry_name,$(1))) +case=$$$$case \
	  +coverage=$$(abspath $$(@D))/$(1).dat </dev/null >$$$$log 2>&1; code=$$$$?; \
	if [ $$$$code -eq 0 ] && grep -qx "PASS $$$$name" $$$$log && ! grep -q '^FAIL' $$$$log; then \
	  echo "PASS $(1)" >$$@; \
	elif [ $$$$code -eq 124 ]; then \
	  echo "FAIL $(1): wall-clock timeout after $$(TEST_TIMEOUT) s" >$$@; \
	else \
	  reason=$$$$(grep -m1 '^FAIL' $$$$log | sed 's/^FAIL [^:]*: //'); \
	  [ -n "$$$$reason" ] || reason="exit code $$$$code without a verdict"; \
	  echo "FAIL $(1): $$$$reason" >$$@; \
	fi; \
	check='$$(TEST_CASE_CHECK_$$(call entry_name,$(1)))'; \
	if [ -n "$$$$check" ] && grep -q '^PASS' $$@; then \
	  if $$$$check $$$$case >>$$$$log 2>&1; then :; \
	  else echo "FAIL $(1): case check failed (exit $$$$?), see $$$$log" >$$@; fi; \
	fi; \
	cat $$@
endef
TEST_SPECIAL_ENTRIES := $(foreach entry,$(TESTS),$(if $(or $(call entry_build,$(entry)),$(TEST_CASE_CHECK_$(call entry_name,$(entry)))),$(entry)))
$(foreach entry,$(TEST_SPECIAL_ENTRIES),$(eval $(call test_entry_rule,$(entry))))
