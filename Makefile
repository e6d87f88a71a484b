include tools/tools.mk
include dv/scripts/python.mk
-include dv/murphi/murphi.mk
-include dv/model/model.mk
-include $(wildcard dv/tb/*.mk)
-include $(wildcard dv/unit/*/unit.mk)
-include dv/formal/formal.mk
-include dv/mutants/mutants.mk
-include dv/coverage/coverage.mk
-include dv/ldc/ldc.mk

.DEFAULT_GOAL := check
.DELETE_ON_ERROR:

BUILD ?= build
JOBS ?= $(shell nproc)

# COMPILER CACHE
# Every testbench build compiles the simulator's runtime and the harness again, and a test run
# makes over twenty builds. A compiler cache in the build folder keeps each object once. Sub-makes
# in other folders inherit the settings of the first make.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR ?= true
endif
TOP := atw_top

# DESIGN FILES
DESIGN_F ?= rtl/atw.f
MACROS_F ?= rtl/macros.f
CHECKERS_F ?= rtl/chk.f
MACRO_MODELS = $(shell cat $(MACROS_F) 2>/dev/null)
MACRO_NAMES = $(basename $(notdir $(MACRO_MODELS)))

# Black boxes for elaboration come from the PDK's Liberty files of the macros
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
MACRO_LIBS = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(name).lib)

# BUILD PARAMETERS
AXI_DATA_WIDTH ?= 128
AXI_ADDR_WIDTH ?= 40
MAX_READ_BURSTS ?= 32
TCACHE_KB ?= 32
PARAMS := AXI_DATA_WIDTH=$(AXI_DATA_WIDTH) AXI_ADDR_WIDTH=$(AXI_ADDR_WIDTH) \
	MAX_READ_BURSTS=$(MAX_READ_BURSTS) TCACHE_KB=$(TCACHE_KB)

# Parameter sets linted beside the default build, each a comma-separated list of overrides
LINT_BUILDS ?= AXI_DATA_WIDTH=64 AXI_DATA_WIDTH=256 \
	MAX_READ_BURSTS=8 MAX_READ_BURSTS=24 MAX_READ_BURSTS=64 \
	TCACHE_KB=16 TCACHE_KB=64
LINT_WAIVERS := rtl/lint/waivers.vlt

# TESTBENCH
# Tests are NAME or NAME@SEED; TEST_ARGS_<NAME> adds options and plusargs to every run of NAME.
TESTS ?= smoke@1 smoke@2
UNIT_TESTS ?= unit_setup_math unit_warp unit_filter unit_tcache unit_display_sync
TEST_TIMEOUT ?= 600
TEST_JOBS ?= $(shell n=$$(nproc); echo $$(( n > 3 ? n / 2 : n )))
DEFAULT_SEED ?= 1

TB_BUILD := $(BUILD)/tb/w$(AXI_DATA_WIDTH)_r$(MAX_READ_BURSTS)_c$(TCACHE_KB)$(if $(filter 1,$(COVERAGE)),_cov)
TB := $(TB_BUILD)/Vatw_top
TB_SOURCES = $(wildcard dv/tb/*.cpp) $(MODEL_SOURCES)
MODEL_SOURCES ?= $(filter-out %_selftest.cpp,$(wildcard dv/model/*.cpp))
TB_INCLUDES = dv/tb dv/model sw
TB_CFLAGS = -std=c++17 -O2 -Wall $(addprefix -I,$(abspath $(TB_INCLUDES))) \
	$(foreach param,$(PARAMS),-DATW_$(param))
TB_DEPENDS = $(TB_SOURCES) $(wildcard dv/tb/*.h dv/model/*.h sw/*.h) \
	$(wildcard rtl/*.v rtl/*.vh rtl/*.f rtl/*/*.v rtl/*/*.sv rtl/*/*.f) \
	$(DESIGN_F) $(MACROS_F) $(CHECKERS_F)
RESULTS := $(BUILD)/test/results

.PHONY: check lint elab test tb tests-only units-only versions clean

# Every step runs, so one failure does not hide another. The engine's steps come first, then
# the lens corrector's; the test step runs both blocks' test lists.
check:
	@status=0; \
	for step in lint elab test formal coverage mutants ldc-lint ldc-elab ldc-units; do \
	  $(MAKE) --no-print-directory $$step || status=1; \
	done; \
	exit $$status

# LINT
lint: $(DESIGN_F) $(CHECKERS_F) $(MACROS_F)
	@status=0; \
	for build in default $(LINT_BUILDS); do \
	  overrides=$$(echo $$build | tr ',' ' ' | sed -e 's/default//' -e 's/\([^ ][^ ]*\)/-G\1/g'); \
	  echo "lint: $$build"; \
	  $(LINT_VERILATOR) --top-module $(TOP) $$overrides $(LINT_WAIVERS) \
	    -f $(DESIGN_F) -f $(MACROS_F) -f $(CHECKERS_F) || status=1; \
	  $(LINT_SLANG) --top $(TOP) $$overrides \
	    -f $(DESIGN_F) -f $(MACROS_F) -f $(CHECKERS_F) || status=1; \
	done; \
	exit $$status

# ELABORATION
elab: $(DESIGN_F) $(MACROS_F)
	$(ELAB) $(TOP) $(DESIGN_F) $(BUILD)/elab "$(MACRO_MODELS)" "$(MACRO_LIBS)"

# TESTBENCH BUILD
tb: $(TB)

$(TB): $(TB_DEPENDS)
	@mkdir -p $(TB_BUILD)
	$(SIM_VERILATE) $(SIM_FLAGS) -j $(JOBS) --top-module $(TOP) \
	  $(foreach param,$(PARAMS),-G$(param)) \
	  -Mdir $(TB_BUILD)/obj -o $(abspath $(TB)) \
	  -CFLAGS '$(TB_CFLAGS)' \
	  -f $(DESIGN_F) -f $(MACROS_F) -f $(CHECKERS_F) \
	  $(abspath $(TB_SOURCES))

# TEST RUNS
# A run passes only if it exits 0 and prints its own PASS line and no FAIL line.
test_name = $(firstword $(subst @, ,$(1)))
test_seed = $(or $(word 2,$(subst @, ,$(1))),$(DEFAULT_SEED))

$(RESULTS)/%.result: $(TB)
	@mkdir -p $(@D)
	@name=$(call test_name,$*); seed=$(call test_seed,$*); log=$(RESULTS)/$*.log; \
	timeout $(TEST_TIMEOUT) $(TB) --test $$name --seed $$seed $(TEST_ARGS_$(call test_name,$*)) \
	  +coverage=$(abspath $(RESULTS))/$*.dat \
	  </dev/null >$$log 2>&1; code=$$?; \
	if [ $$code -eq 0 ] && grep -qx "PASS $$name" $$log && ! grep -q '^FAIL' $$log; then \
	  echo "PASS $*" >$@; \
	elif [ $$code -eq 124 ]; then \
	  echo "FAIL $*: wall-clock timeout after $(TEST_TIMEOUT) s" >$@; \
	else \
	  reason=$$(grep -m1 '^FAIL' $$log | sed 's/^FAIL [^:]*: //'); \
	  [ -n "$$reason" ] || reason="exit code $$code without a verdict"; \
	  echo "FAIL $*: $$reason" >$@; \
	fi; \
	cat $@

$(RESULTS)/unit-%.result:
	@mkdir -p $(@D)
	@if $(MAKE) --no-print-directory $* >$(RESULTS)/unit-$*.log 2>&1; then \
	  echo "PASS unit $*" >$@; \
	else \
	  echo "FAIL unit $*: see $(RESULTS)/unit-$*.log" >$@; \
	fi; \
	cat $@

TEST_RESULTS = $(addprefix $(RESULTS)/,$(addsuffix .result,$(TESTS)))
UNIT_RESULTS = $(addprefix $(RESULTS)/unit-,$(addsuffix .result,$(UNIT_TESTS)))

tests-only: $(TEST_RESULTS) $(UNIT_RESULTS)
units-only: $(UNIT_RESULTS)

# A harness that does not build fails every test in the list.
test:
	@rm -rf $(RESULTS); mkdir -p $(RESULTS)
	@$(MAKE) --no-print-directory python-env || \
	  echo "python-env failed, so every case check that imports NumPy or SciPy will fail"
	@if $(MAKE) --no-print-directory tb; then \
	  $(MAKE) --no-print-directory -k -j$(TEST_JOBS) tests-only; \
	else \
	  for entry in $(TESTS); do \
	    echo "FAIL $$entry: testbench did not build" | tee $(RESULTS)/$$entry.result; \
	  done; \
	  $(MAKE) --no-print-directory -k -j$(TEST_JOBS) units-only; \
	fi; true
	@$(TEST_SUMMARY) true
	@passed=$$(cat $(RESULTS)/*.result 2>/dev/null | grep -c '^PASS'); \
	expected=$(words $(TESTS) $(UNIT_TESTS)); \
	failed=$$((expected - passed)); \
	echo "$$passed passed, $$failed failed"; \
	status=0; [ $$failed -eq 0 ] && [ $$expected -gt 0 ] || status=1; \
	$(if $(strip $(LDC_TESTS)),$(MAKE) --no-print-directory ldc-test || status=1;) \
	exit $$status

versions:
	@$(TOOL_VERSIONS)

clean:
	rm -rf $(BUILD)
