# LENS CORRECTOR
# The corrector builds from its own file lists, so it lints, elaborates, tests and synthesizes
# without the engine's units. Its variables and targets carry an LDC_ or ldc- prefix.
LDC_TOP := atw_ldc_top
LDC_DESIGN_F := rtl/ldc.f
LDC_CHECKERS_F := rtl/ldc_chk.f
LDC_MACROS_F := rtl/ldc_macros.f
LDC_MACRO_MODELS = $(shell cat $(LDC_MACROS_F) 2>/dev/null)
LDC_MACRO_NAMES = $(basename $(notdir $(LDC_MACRO_MODELS)))
LDC_MACRO_LIBS = $(foreach name,$(LDC_MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(name).lib)

# BUILD PARAMETERS
LDC_AXI_DATA_WIDTH ?= 128
LDC_AXI_ADDR_WIDTH ?= 40
LDC_MAX_READ_BURSTS ?= 32
LDC_CACHE_ROWS ?= 16
LDC_PARAMS := AXI_DATA_WIDTH=$(LDC_AXI_DATA_WIDTH) AXI_ADDR_WIDTH=$(LDC_AXI_ADDR_WIDTH) \
	MAX_READ_BURSTS=$(LDC_MAX_READ_BURSTS) CACHE_ROWS=$(LDC_CACHE_ROWS)

# Parameter sets linted and elaborated beside the default build, each a comma-separated list of
# overrides
LDC_LINT_BUILDS ?= AXI_DATA_WIDTH=64 AXI_DATA_WIDTH=256 AXI_ADDR_WIDTH=32 AXI_ADDR_WIDTH=64 \
	MAX_READ_BURSTS=8 MAX_READ_BURSTS=24 MAX_READ_BURSTS=64 \
	CACHE_ROWS=8 CACHE_ROWS=32
LDC_ELAB_BUILDS ?= $(LDC_LINT_BUILDS)

.PHONY: ldc-lint ldc-elab ldc-synth

# LINT
ldc-lint: $(LDC_DESIGN_F) $(LDC_CHECKERS_F) $(LDC_MACROS_F)
	@status=0; \
	for build in default $(LDC_LINT_BUILDS); do \
	  overrides=$$(echo $$build | tr ',' ' ' | sed -e 's/default//' -e 's/\([^ ][^ ]*\)/-G\1/g'); \
	  echo "ldc-lint: $$build"; \
	  $(LINT_VERILATOR) --top-module $(LDC_TOP) $$overrides $(LINT_WAIVERS) \
	    -f $(LDC_DESIGN_F) -f $(LDC_MACROS_F) -f $(LDC_CHECKERS_F) || status=1; \
	  $(LINT_SLANG) --top $(LDC_TOP) $$overrides \
	    -f $(LDC_DESIGN_F) -f $(LDC_MACROS_F) -f $(LDC_CHECKERS_F) || status=1; \
	done; \
	exit $$status

# ELABORATION
# Each build is read through a file list of its own, which sets its parameters and then names the
# design's list. Every build runs, so one failure does not hide another.
ldc-elab: $(LDC_DESIGN_F) $(LDC_MACROS_F)
	@status=0; \
	for build in default $(LDC_ELAB_BUILDS); do \
	  folder=$(BUILD)/ldc/elab/$$(echo $$build | tr ',=' '_-'); \
	  mkdir -p $$folder; \
	  echo $$build | tr ',' '\n' | sed -e '/^default$$/d' -e 's/^/-G/' >$$folder/build.f; \
	  echo "-f $(LDC_DESIGN_F)" >>$$folder/build.f; \
	  echo "ldc-elab: $$build"; \
	  $(ELAB) $(LDC_TOP) $$folder/build.f $$folder "$(LDC_MACRO_MODELS)" "$(LDC_MACRO_LIBS)" || \
	    status=1; \
	done; \
	exit $$status

# UNIT CHECKS
# The model's self-test and SciPy check and the cache's unit testbench. Each runs, so one
# failure does not hide another.
LDC_UNITS := ldc-model-selftest ldc-model-scipy ldc-unit-cache

.PHONY: ldc-units
ldc-units:
	@status=0; \
	for step in $(LDC_UNITS); do \
	  $(MAKE) --no-print-directory $$step || { echo "FAIL $$step"; status=1; }; \
	done; \
	exit $$status

-include dv/ldc/model/model.mk
-include dv/ldc/tb/tests.mk
-include dv/ldc/unit/cache/unit.mk
