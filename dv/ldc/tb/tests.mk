# LENS CORRECTOR TESTS
# An entry is NAME@SEED or NAME@SEED@BUILD, where BUILD names one of the parameter sets below
# and runs the test on that build of the testbench instead of the default one.
LDC_TESTS ?= smoke@1 smoke@2 identity_1080@1 lens_profile@1 \
	grid_16@1 grid_32@1 grid_64@1 odd_size@1 edges@1 edges@2 split_offsets@1 \
	backpressure@1 backpressure@2 two_frames@1 two_frames@2 late_frame@1 late_frame@2 \
	panel_small@1 \
	smoke@1@w64 smoke@1@w256 grid_16@1@w64 grid_16@1@w256 \
	split_offsets@1@r8 split_offsets@1@c8 split_offsets@1@c32 edges@1@r64

# Test files of a group add their entries and parameter sets in a list of their own.
include $(sort $(wildcard dv/ldc/tb/tests_*.mk))

# PARAMETER SETS
LDC_TEST_BUILD_w64 := AXI_DATA_WIDTH=64
LDC_TEST_BUILD_w256 := AXI_DATA_WIDTH=256
LDC_TEST_BUILD_r8 := MAX_READ_BURSTS=8
LDC_TEST_BUILD_r64 := MAX_READ_BURSTS=64
LDC_TEST_BUILD_c8 := CACHE_ROWS=8
LDC_TEST_BUILD_c32 := CACHE_ROWS=32

# Entries that fail on the present RTL, each a known issue of the README. They still run and
# are reported, and do not fail the list.
LDC_KNOWN_FAILURES ?=

# Tests whose run is followed by a check of the files they leave in their case folder
LDC_TEST_CASE_CHECK_lens_profile = $(PYTHON) dv/scripts/ldc_compare_scipy.py

# SETTINGS
# The build parameters and file lists come from the corrector's make include, which reads this
# file. BUILD is set here too, because the Makefile sets it only after its includes.
BUILD ?= build
LDC_TEST_TIMEOUT ?= 600
LDC_TEST_JOBS ?= $(shell n=$$(nproc); echo $$(( n > 3 ? n / 2 : n )))
LDC_RESULTS = $(BUILD)/ldc/test/results

LDC_TB_SOURCES = $(wildcard dv/ldc/tb/*.cpp) dv/tb/axi_memory.cpp dv/tb/apb_driver.cpp \
	$(LDC_MODEL_SOURCES)
LDC_MODEL_SOURCES ?= $(filter-out %_selftest.cpp %_main.cpp,$(wildcard dv/ldc/model/*.cpp))
LDC_TB_INCLUDES = dv/ldc/tb dv/tb dv/ldc/model sw
LDC_TB_CFLAGS = -std=c++17 -O2 -Wall $(addprefix -I,$(abspath $(LDC_TB_INCLUDES)))
LDC_TB_DEPENDS = $(LDC_TB_SOURCES) $(wildcard dv/ldc/tb/*.h dv/ldc/model/*.h dv/tb/*.h sw/*.h) \
	$(wildcard rtl/*.v rtl/*.vh rtl/*.f rtl/*/*.v rtl/*/*.sv rtl/*/*.f) \
	$(LDC_DESIGN_F) $(LDC_MACROS_F) $(LDC_CHECKERS_F) \
	$(shell cat $(LDC_DESIGN_F) $(LDC_MACROS_F) $(LDC_CHECKERS_F) 2>/dev/null | grep -v '^[-+]')

# BUILDS
# A parameter takes its value from the set, else from the default build.
ldc_param_names := AXI_DATA_WIDTH AXI_ADDR_WIDTH MAX_READ_BURSTS CACHE_ROWS
ldc_param = $(or $(patsubst $(1)=%,%,$(filter $(1)=%,$(2))),$(LDC_$(1)))
ldc_params = $(foreach name,$(ldc_param_names),$(name)=$(call ldc_param,$(name),$(1)))
ldc_tb_name = w$(call ldc_param,AXI_DATA_WIDTH,$(1))_a$(call ldc_param,AXI_ADDR_WIDTH,$(1))_r$(call ldc_param,MAX_READ_BURSTS,$(1))_c$(call ldc_param,CACHE_ROWS,$(1))
ldc_tb = $(BUILD)/ldc/tb/$(call ldc_tb_name,$(1))$(if $(filter 1,$(COVERAGE)),_cov)/Vatw_ldc_top

ldc_entry_name = $(word 1,$(subst @, ,$(1)))
ldc_entry_seed = $(or $(word 2,$(subst @, ,$(1))),1)
ldc_entry_set = $(word 3,$(subst @, ,$(1)))
ldc_entry_tb = $(call ldc_tb,$(LDC_TEST_BUILD_$(call ldc_entry_set,$(1))))

LDC_TB = $(call ldc_tb,)
LDC_TEST_TBS = $(sort $(foreach entry,$(LDC_TESTS),$(call ldc_entry_tb,$(entry))))

.PHONY: ldc-tb ldc-tbs ldc-test ldc-tests-only

ldc-tb: $(LDC_TB)

ldc-tbs: $(LDC_TEST_TBS)

define ldc_tb_rule
$(call ldc_tb,$(1)): $$(LDC_TB_DEPENDS)
	@mkdir -p $$(@D)
	$$(SIM_VERILATE) $$(SIM_FLAGS) -j $$(or $$(JOBS),4) --top-module atw_ldc_top \
	  $(foreach param,$(call ldc_params,$(1)),-G$(param)) \
	  -Mdir $$(@D)/obj -o $$(abspath $$@) \
	  -CFLAGS '$$(LDC_TB_CFLAGS) $(foreach param,$(call ldc_params,$(1)),-DLDC_$(param))' \
	  -f $$(LDC_DESIGN_F) -f $$(LDC_MACROS_F) -f $$(LDC_CHECKERS_F) \
	  $$(abspath $$(LDC_TB_SOURCES))
endef
LDC_TEST_SETS := $(sort $(foreach entry,$(LDC_TESTS),$(call ldc_entry_set,$(entry))))
$(eval $(call ldc_tb_rule,))
$(foreach set,$(LDC_TEST_SETS),$(eval $(call ldc_tb_rule,$(LDC_TEST_BUILD_$(set)))))

# RUNS
# A run passes only if it exits 0, prints its own PASS line and no FAIL line, and its case
# check, if it names one, passes on the files it left.
define ldc_entry_rule
$(LDC_RESULTS)/$(1).result:
	@mkdir -p $$(@D)
	@name=$(call ldc_entry_name,$(1)); tb=$(call ldc_entry_tb,$(1)); log=$$(@D)/$(1).log; \
	case=$$(abspath $$(@D))/$(1).case; rm -rf $$$$case; \
	if [ ! -x $$$$tb ]; then echo "FAIL $(1): testbench did not build" >$$@; cat $$@; exit 0; fi; \
	timeout $$(LDC_TEST_TIMEOUT) $$$$tb --test $$$$name --seed $(call ldc_entry_seed,$(1)) \
	  $$(LDC_TEST_ARGS_$(call ldc_entry_name,$(1))) +case=$$$$case \
	  +coverage=$$(abspath $$(@D))/$(1).dat </dev/null >$$$$log 2>&1; code=$$$$?; \
	if [ $$$$code -eq 0 ] && grep -qx "PASS $$$$name" $$$$log && ! grep -q '^FAIL' $$$$log; then \
	  echo "PASS $(1)" >$$@; \
	elif [ $$$$code -eq 124 ]; then \
	  echo "FAIL $(1): wall-clock timeout after $$(LDC_TEST_TIMEOUT) s" >$$@; \
	else \
	  reason=$$$$(grep -m1 '^FAIL' $$$$log | sed 's/^FAIL [^:]*: //'); \
	  [ -n "$$$$reason" ] || reason="exit code $$$$code without a verdict"; \
	  echo "FAIL $(1): $$$$reason" >$$@; \
	fi; \
	check='$$(LDC_TEST_CASE_CHECK_$(call ldc_entry_name,$(1)))'; \
	if [ -n "$$$$check" ] && grep -q '^PASS' $$@; then \
	  if $$$$check $$$$case >>$$$$log 2>&1; then :; \
	  else echo "FAIL $(1): case check failed (exit $$$$?), see $$$$log" >$$@; fi; \
	fi; \
	cat $$@
endef
$(foreach entry,$(LDC_TESTS),$(eval $(call ldc_entry_rule,$(entry))))

LDC_CASE_CHECKS = $(foreach entry,$(LDC_TESTS),$(LDC_TEST_CASE_CHECK_$(call ldc_entry_name,$(entry))))

ldc-tests-only: $(addprefix $(LDC_RESULTS)/,$(addsuffix .result,$(LDC_TESTS)))

# Testbenches build first, one parameter set at a time; one that fails leaves its entries to
# report it. The Python environment is made only when a case check will need it.
ldc-test:
	@rm -rf $(LDC_RESULTS); mkdir -p $(LDC_RESULTS)
	@if [ -n "$(strip $(LDC_CASE_CHECKS))" ]; then \
	  $(MAKE) --no-print-directory python-env || \
	    echo "python-env failed, so every case check that imports NumPy or SciPy will fail"; \
	fi
	@for tb in $(LDC_TEST_TBS); do \
	  $(MAKE) --no-print-directory $$tb || echo "testbench $$tb did not build"; \
	done
	@$(MAKE) --no-print-directory -k -j$(LDC_TEST_JOBS) ldc-tests-only; true
	@passed=$$(cat $(LDC_RESULTS)/*.result 2>/dev/null | grep -c '^PASS'); \
	expected=$(words $(LDC_TESTS)); \
	failed=$$((expected - passed)); \
	known=0; \
	for entry in $(LDC_KNOWN_FAILURES); do \
	  if grep -q '^FAIL' $(LDC_RESULTS)/$$entry.result 2>/dev/null; then \
	    echo "known issue: $$(cat $(LDC_RESULTS)/$$entry.result)"; known=$$((known + 1)); \
	  elif grep -q '^PASS' $(LDC_RESULTS)/$$entry.result 2>/dev/null; then \
	    echo "known issue $$entry now passes"; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed ($$known of them known issues)"; \
	[ $$failed -eq $$known ] && [ $$expected -gt 0 ]
