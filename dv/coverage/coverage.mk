# LINE AND BRANCH COVERAGE
# The test list and the unit testbenches run under Verilator with coverage on, in a build
# folder of their own. Only the data of passing runs is merged.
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

# Shell lines of one unit run, which keep the data only if the unit passes
define coverage_unit_run
mkdir -p $(COVERAGE_DIR)/units/$(1); \
	if ATW_COVERAGE_DATA=$(COVERAGE_DIR)/units/$(1) \
	  $(MAKE) --no-print-directory $(1) BUILD=$(COVERAGE_DIR)/build \
	  UNIT_VERILATE="$(call coverage_unit_verilate,$(1))" \
	  UNIT_SETUP_MATH_VERILATE="$(call coverage_unit_verilate,$(1))" \
	  TCACHE_UNIT_VERILATE="$(call coverage_unit_verilate,$(1))" \
	  TCACHE_UNIT_CONFIGS="$(COVERAGE_TCACHE_CONFIGS)" \
	  >$(COVERAGE_DIR)/units/$(1).log 2>&1 && ls $(COVERAGE_DIR)/units/$(1)/*.dat >/dev/null 2>&1; then \
	  for data in $(COVERAGE_DIR)/units/$(1)/*.dat; do \
	    cp $$data $(COVERAGE_DIR)/data/$(1)-$$(basename $$data); \
	  done; \
	  echo "coverage: $(1) passed"; \
	else \
	  echo "coverage: $(1) left out, see $(COVERAGE_DIR)/units/$(1).log"; status=1; \
	fi;
endef

.PHONY: coverage coverage-report

coverage:
	@rm -rf $(COVERAGE_DIR); mkdir -p $(COVERAGE_DIR)/data
	@$(if $(COVERAGE_TESTS),$(MAKE) --no-print-directory test COVERAGE=1 \
	  BUILD=$(COVERAGE_DIR)/build TESTS="$(COVERAGE_TESTS)" UNIT_TESTS= LDC_TESTS= JOBS=$(JOBS) \
	  TEST_JOBS=$(COVERAGE_JOBS) SIM_VERILATE="$(COVERAGE_VERILATE)"; true,true)
	@status=0; \
	for result in $(COVERAGE_DIR)/build/test/results/*.result; do \
	  [ -f $$result ] || continue; \
	  entry=$$(basename $$result .result); \
	  if grep -q '^PASS' $$result && [ -f $(COVERAGE_DIR)/build/test/results/$$entry.dat ]; then \
	    cp $(COVERAGE_DIR)/build/test/results/$$entry.dat $(COVERAGE_DIR)/data/test-$$entry.dat; \
	  else \
	    echo "coverage: $$entry left out: $$(cat $$result)"; status=1; \
	  fi; \
	done; \
	$(foreach unit,$(COVERAGE_UNITS),$(call coverage_unit_run,$(unit))) \
	echo $$status >$(COVERAGE_DIR)/runs.status
	@$(MAKE) --no-print-directory coverage-report
	@[ "$$(cat $(COVERAGE_DIR)/runs.status)" = 0 ] || \
	  { echo "coverage: some runs failed, so the figures above are incomplete"; exit 1; }

coverage-report:
	@ls $(COVERAGE_DIR)/data/*.dat >/dev/null 2>&1 || { echo "coverage: no data"; exit 1; }
	@verilator_coverage --write $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/data/*.dat
	@python3 dv/coverage/report.py --exclusions $(COVERAGE_EXCLUSIONS) \
	  --minimum $(COVERAGE_MIN) --plan $(COVERAGE_PLAN) --annotate $(COVERAGE_DIR)/uncovered.txt \
	  $(COVERAGE_DIR)/merged.dat
