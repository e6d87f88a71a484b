# LINE AND BRANCH COVERAGE
# The engine's and the lens corrector's test lists run under Verilator with coverage on, each block
# in a folder of its own, with the engine's unit testbenches beside them. Only the data of passing
# runs is merged, and each block is reported on its own data, so the primitives they share are
# counted once per block.
COVERAGE_DIR = $(abspath $(or $(BUILD),build))/coverage
COVERAGE_MIN ?= 90
COVERAGE_JOBS ?= $(TEST_JOBS)
COVERAGE_TESTS ?= $(TESTS)
COVERAGE_UNITS ?= unit_setup_math unit_warp unit_filter unit_tcache
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
# The test plan names the cover points that the merged runs must reach.
COVERAGE_PLAN := doc/test_plan.rst
# The cache bench runs one configuration per parameter value here, every combination in make test
COVERAGE_TCACHE_CONFIGS ?= 16-8-64 32-32-128 64-64-256
ENGINE_COVERAGE_DIR = $(COVERAGE_DIR)/engine

# Toggle coverage is left out because it is not reported. The functions that register the
# coverage points are split, since the compiler takes over ten minutes on them whole.
COVERAGE_VERILATE ?= verilator --coverage-line --coverage-user --output-split-cfuncs 300

# Each unit bench gets a bound module that writes its data when the model ends.
COVERAGE_BIND_unit_setup_math := atw_setup_math
COVERAGE_BIND_unit_warp := atw_project
COVERAGE_BIND_unit_filter := atw_filter
COVERAGE_BIND_unit_tcache := atw_tcache
COVERAGE_DUMP = $(abspath dv/coverage/atw_coverage_dump.sv dv/coverage/coverage_dump.cpp)
coverage_unit_verilate = $(COVERAGE_VERILATE) +define+ATW_COVERAGE_BIND=$(COVERAGE_BIND_$(1)) \
	$(COVERAGE_DUMP)

# LENS CORRECTOR
# Every entry of the list runs on the build of its parameter set. The entries that simulate a
# whole 1920x1080 frame for a throughput, accuracy or panel-timing figure are left out: they
# take two thirds of the run, reach no line, branch or cover point that the other entries do
# not, and make test runs them.
LDC_COVERAGE_LEFT_OUT := identity_1080 lens_profile target_throughput target_panel_1080p90 \
	lens_throughput envelope_throughput
LDC_COVERAGE_TESTS ?= $(foreach entry,$(LDC_TESTS),\
	$(if $(filter $(LDC_COVERAGE_LEFT_OUT),$(call ldc_entry_name,$(entry))),,$(entry)))
# The builds keep each always block whole. Split, a combinational block leaves the count of a
# line that depends on no branch in a part of its own, which runs only in the settle at time
# zero, and the harness clears the counts at the release of reset.
LDC_COVERAGE_VERILATE ?= $(COVERAGE_VERILATE) -fno-split
LDC_COVERAGE_JOBS ?= $(LDC_TEST_JOBS)
LDC_COVERAGE_EXCLUSIONS := dv/coverage/ldc_exclusions.txt
LDC_COVERAGE_PLAN := doc/ldc_test_plan.rst
LDC_COVERAGE_DIR = $(COVERAGE_DIR)/ldc
LDC_COVERAGE_RESULTS = $(LDC_COVERAGE_DIR)/build/ldc/test/results
LDC_COVERAGE_MAKE = $(MAKE) --no-print-directory COVERAGE=1 BUILD=$(LDC_COVERAGE_DIR)/build \
	SIM_VERILATE="$(LDC_COVERAGE_VERILATE)" JOBS=$(JOBS)
# Points are kept by file and line, so data of builds made from different versions of the RTL
# does not merge into a true figure. The sources are summed before and after the run to catch it.
LDC_COVERAGE_SOURCES = $(LDC_DESIGN_F) $(LDC_MACROS_F) $(LDC_CHECKERS_F) $(wildcard rtl/*.vh) \
	$(shell cat $(LDC_DESIGN_F) $(LDC_MACROS_F) $(LDC_CHECKERS_F) 2>/dev/null | grep -v '^[-+]')

# Shell lines of one unit run, which keep the data only if the unit passes
define coverage_unit_run
mkdir -p $(ENGINE_COVERAGE_DIR)/units/$(1); \
	if ATW_COVERAGE_DATA=$(ENGINE_COVERAGE_DIR)/units/$(1) \
	  $(MAKE) --no-print-directory $(1) BUILD=$(ENGINE_COVERAGE_DIR)/build \
	  UNIT_VERILATE="$(call coverage_unit_verilate,$(1))" \
	  UNIT_SETUP_MATH_VERILATE="$(call coverage_unit_verilate,$(1))" \
	  TCACHE_UNIT_VERILATE="$(call coverage_unit_verilate,$(1))" \
	  TCACHE_UNIT_CONFIGS="$(COVERAGE_TCACHE_CONFIGS)" \
	  >$(ENGINE_COVERAGE_DIR)/units/$(1).log 2>&1 \
	  && ls $(ENGINE_COVERAGE_DIR)/units/$(1)/*.dat >/dev/null 2>&1; then \
	  for data in $(ENGINE_COVERAGE_DIR)/units/$(1)/*.dat; do \
	    cp $$data $(ENGINE_COVERAGE_DIR)/data/$(1)-$$(basename $$data); \
	  done; \
	  echo "coverage: $(1) passed"; \
	else \
	  echo "coverage: $(1) left out, see $(ENGINE_COVERAGE_DIR)/units/$(1).log"; status=1; \
	fi;
endef

# Shell lines that keep the data of the passing entries of a results folder
# $(1) results folder, $(2) data folder
define coverage_keep_passing
for result in $(1)/*.result; do \
	  [ -f "$$result" ] || continue; \
	  entry=$$(basename $$result .result); \
	  if grep -q '^PASS' $$result && [ -f $(1)/$$entry.dat ]; then \
	    cp $(1)/$$entry.dat $(2)/test-$$entry.dat; \
	  else \
	    echo "coverage: $$entry left out: $$(cat $$result)"; status=1; \
	  fi; \
	done;
endef

.PHONY: coverage coverage-engine coverage-ldc coverage-report coverage-report-engine \
	coverage-report-ldc

# Both blocks run and report, so one failure does not hide the other.
coverage:
	@status=0; \
	$(MAKE) --no-print-directory coverage-engine || status=1; \
	$(MAKE) --no-print-directory coverage-ldc || status=1; \
	echo; \
	cat $(ENGINE_COVERAGE_DIR)/summary.txt $(LDC_COVERAGE_DIR)/summary.txt 2>/dev/null; \
	exit $$status

# ENGINE
coverage-engine:
	@rm -rf $(ENGINE_COVERAGE_DIR); mkdir -p $(ENGINE_COVERAGE_DIR)/data
	@$(if $(COVERAGE_TESTS),$(MAKE) --no-print-directory test COVERAGE=1 \
	  BUILD=$(ENGINE_COVERAGE_DIR)/build TESTS="$(COVERAGE_TESTS)" UNIT_TESTS= LDC_TESTS= \
	  JOBS=$(JOBS) TEST_JOBS=$(COVERAGE_JOBS) SIM_VERILATE="$(COVERAGE_VERILATE)"; true,true)
	@status=0; \
	$(call coverage_keep_passing,$(ENGINE_COVERAGE_DIR)/build/test/results,\
	  $(ENGINE_COVERAGE_DIR)/data) \
	$(foreach unit,$(COVERAGE_UNITS),$(call coverage_unit_run,$(unit))) \
	echo $$status >$(ENGINE_COVERAGE_DIR)/runs.status
	@$(MAKE) --no-print-directory coverage-report-engine
	@[ "$$(cat $(ENGINE_COVERAGE_DIR)/runs.status)" = 0 ] || \
	  { echo "coverage: some engine runs failed, so the figures above are incomplete"; exit 1; }

coverage-report-engine:
	@ls $(ENGINE_COVERAGE_DIR)/data/*.dat >/dev/null 2>&1 || \
	  { echo "coverage: no engine data"; exit 1; }
	@verilator_coverage --write $(ENGINE_COVERAGE_DIR)/merged.dat $(ENGINE_COVERAGE_DIR)/data/*.dat
	@python3 dv/coverage/report.py --block engine --exclusions $(COVERAGE_EXCLUSIONS) \
	  --minimum $(COVERAGE_MIN) --plan $(COVERAGE_PLAN) \
	  --annotate $(ENGINE_COVERAGE_DIR)/uncovered.txt --summary $(ENGINE_COVERAGE_DIR)/summary.txt \
	  $(ENGINE_COVERAGE_DIR)/merged.dat

# LENS CORRECTOR
# ldc-test builds each parameter set's testbench once before the runs.
coverage-ldc:
	@rm -rf $(LDC_COVERAGE_DIR); mkdir -p $(LDC_COVERAGE_DIR)/data
	@cat $(LDC_COVERAGE_SOURCES) | md5sum >$(LDC_COVERAGE_DIR)/sources.start
	@$(if $(strip $(LDC_COVERAGE_TESTS)),$(LDC_COVERAGE_MAKE) ldc-test \
	  LDC_TESTS="$(LDC_COVERAGE_TESTS)" LDC_TEST_JOBS=$(LDC_COVERAGE_JOBS); true,true)
	@cat $(LDC_COVERAGE_SOURCES) | md5sum >$(LDC_COVERAGE_DIR)/sources.end
	@status=0; \
	cmp -s $(LDC_COVERAGE_DIR)/sources.start $(LDC_COVERAGE_DIR)/sources.end || \
	  { echo "coverage: the corrector's RTL changed during the run, so its data mixes versions"; \
	    status=1; }; \
	for entry in $(LDC_COVERAGE_TESTS); do \
	  [ -f $(LDC_COVERAGE_RESULTS)/$$entry.result ] || \
	    { echo "coverage: $$entry has no result"; status=1; }; \
	done; \
	$(call coverage_keep_passing,$(LDC_COVERAGE_RESULTS),$(LDC_COVERAGE_DIR)/data) \
	echo $$status >$(LDC_COVERAGE_DIR)/runs.status
	@$(MAKE) --no-print-directory coverage-report-ldc
	@[ "$$(cat $(LDC_COVERAGE_DIR)/runs.status)" = 0 ] || \
	  { echo "coverage: some corrector runs failed, so the figures above are incomplete"; exit 1; }

coverage-report-ldc:
	@ls $(LDC_COVERAGE_DIR)/data/*.dat >/dev/null 2>&1 || \
	  { echo "coverage: no corrector data"; exit 1; }
	@verilator_coverage --write $(LDC_COVERAGE_DIR)/merged.dat $(LDC_COVERAGE_DIR)/data/*.dat
	@python3 dv/coverage/report.py --block ldc --exclusions $(LDC_COVERAGE_EXCLUSIONS) \
	  --minimum $(COVERAGE_MIN) --plan $(LDC_COVERAGE_PLAN) \
	  --annotate $(LDC_COVERAGE_DIR)/uncovered.txt --summary $(LDC_COVERAGE_DIR)/summary.txt \
	  $(LDC_COVERAGE_DIR)/merged.dat

coverage-report:
	@status=0; \
	$(MAKE) --no-print-directory coverage-report-engine || status=1; \
	$(MAKE) --no-print-directory coverage-report-ldc || status=1; \
	exit $$status
