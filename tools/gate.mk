# GATE-LEVEL CHECKS
# Equivalence of the synthesized and routed netlists with the RTL, top-level tests on the
# synthesized netlist, and its reset from X. None of them runs in make check. GATE_BLOCK=ldc
# points every step at the lens corrector, which the ldc- targets below do.
GATE_BLOCK ?=

ifeq ($(GATE_BLOCK),ldc)
GATE_BUILD := $(or $(BUILD),build)/ldc
GATE_PREFIX := ldc-
GATE_TOP := atw_ldc_top
GATE_SYNTH := ldc-synth
GATE_SDC := syn/ldc_constraints.sdc
GATE_DESIGN_F := rtl/ldc.f
GATE_MACROS_F := rtl/ldc_macros.f
GATE_MACRO_NAMES = $(LDC_MACRO_NAMES)
GATE_TESTS ?= smoke@1
GATE_RESET_BENCH := dv/gate/atw_ldc_gate_reset_tb.sv
GATE_RESET_TOP := atw_ldc_gate_reset_tb
GATE_TB_SOURCES = $(LDC_TB_SOURCES)
GATE_TB_CFLAGS = $(LDC_TB_CFLAGS) $(foreach param,$(LDC_PARAMS),-DLDC_$(param))
GATE_TB_DEPENDS := $(wildcard dv/ldc/tb/*.cpp dv/ldc/tb/*.h dv/ldc/model/*.cpp \
	dv/ldc/model/*.h dv/tb/axi_memory.* dv/tb/apb_driver.* sw/*.h)
GATE_TEST_TIMEOUT = $(LDC_TEST_TIMEOUT)
gate_test_args = $(LDC_TEST_ARGS_$(1)) +case=$(abspath $(GATE_RESULTS))/$(2).case
else
GATE_BUILD := $(or $(BUILD),build)
GATE_PREFIX :=
GATE_TOP := $(or $(TOP),atw_top)
GATE_SYNTH := synth
GATE_SDC := syn/constraints.sdc
GATE_DESIGN_F := $(or $(DESIGN_F),rtl/atw.f)
GATE_MACROS_F := $(or $(MACROS_F),rtl/macros.f)
GATE_MACRO_NAMES = $(MACRO_NAMES)
GATE_TESTS ?= smoke@1 frame_small@1
GATE_RESET_BENCH := dv/gate/atw_gate_reset_tb.sv
GATE_RESET_TOP := atw_gate_reset_tb
GATE_TB_SOURCES = $(TB_SOURCES)
GATE_TB_CFLAGS = $(TB_CFLAGS)
GATE_TB_DEPENDS := $(wildcard dv/tb/*.cpp dv/tb/*.h dv/model/*.cpp dv/model/*.h sw/*.h)
GATE_TEST_TIMEOUT = $(TEST_TIMEOUT)
gate_test_args = $(TEST_ARGS_$(1))
endif

GATE_DIR := $(GATE_BUILD)/gate
SYNTH_NETLIST := $(GATE_BUILD)/synth/$(GATE_TOP).v
PROOF_DIR := $(GATE_BUILD)/synth/proof
PROOF_STAMP := $(PROOF_DIR)/netlist.sha256
ROUTED_NETLIST ?= $(GATE_BUILD)/pnr/$(GATE_TOP).v
ROUTED_INPUT ?= $(firstword $(wildcard $(dir $(ROUTED_NETLIST))1_2_yosys.v \
	$(dir $(ROUTED_NETLIST))flow/results/asap7/$(GATE_TOP)/base/1_2_yosys.v))

EQ_BUDGET_S ?= 3600
EQ_THREADS ?= 2
GATE_RESET_SEED ?= 1
GATE_RESET_NETLIST ?= $(SYNTH_NETLIST)
GATE_HOLD ?=

# The block's own sources, include files and macro models
GATE_RTL := $(GATE_DESIGN_F) $(GATE_MACROS_F) $(wildcard rtl/*.vh) \
	$(filter-out -% +%,$(shell cat $(GATE_DESIGN_F) $(GATE_MACROS_F) 2>/dev/null))
GATE_STDCELLS = $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v))

.PHONY: synth-proof eq-synth eq-route gate-smoke gate-reset gate-check gate-netlist-stamp

# SYNTHESIS WITH THE PROOF FOLDER
# The reference and stages come from the run that wrote the netlist, and the stamp ties the
# netlist to them. A plain make synth afterwards leaves a netlist that the stamp refuses. A change
# of the RTL synthesizes again, so these targets are run one at a time.
synth-proof: $(PROOF_STAMP)

$(PROOF_STAMP): $(GATE_RTL) $(GATE_SDC) tools/synth.sh tools/synth.tcl
	@rm -f $@
	SYNTH_PROOF_DIR=$(PROOF_DIR) $(MAKE) --no-print-directory $(GATE_SYNTH)
	sha256sum $(SYNTH_NETLIST) | cut -d ' ' -f 1 >$@

define check_stamp
	@[ "$$(sha256sum $(1) | cut -d ' ' -f 1)" = "$$(cat $(PROOF_STAMP))" ] || \
	  { echo "FAIL: $(1) is not the netlist of the proof run; make $(GATE_PREFIX)synth-proof rewrites it"; exit 1; }
endef

# EQUIVALENCE
eq-synth: $(PROOF_STAMP)
	$(call check_stamp,$(SYNTH_NETLIST))
	PLATFORM_DIR=$(PLATFORM_DIR) EQ_BUDGET_S=$(EQ_BUDGET_S) EQ_THREADS=$(EQ_THREADS) \
	  tools/eqcheck.sh $(GATE_TOP) $(PROOF_DIR) $(SYNTH_NETLIST) $(GATE_DIR)/eq_synth "$(GATE_MACRO_NAMES)"

# The router's netlist is compared with the RTL directly. A netlist laid out from another
# synthesis run is still checked, with a warning, since the stages are only hints.
eq-route: $(PROOF_STAMP)
	@[ -s $(ROUTED_NETLIST) ] || { echo "FAIL: no routed netlist at $(ROUTED_NETLIST) (make $(GATE_PREFIX)pnr)"; exit 1; }
	@if [ -n "$(ROUTED_INPUT)" ] && ! cmp -s $(ROUTED_INPUT) $(SYNTH_NETLIST); then \
	  echo "eq-route: warning, the layout started from another netlist than $(SYNTH_NETLIST)"; fi
	PLATFORM_DIR=$(PLATFORM_DIR) EQ_BUDGET_S=$(EQ_BUDGET_S) EQ_THREADS=$(EQ_THREADS) \
	  tools/eqcheck.sh $(GATE_TOP) $(PROOF_DIR) $(ROUTED_NETLIST) $(GATE_DIR)/eq_route "$(GATE_MACRO_NAMES)"

# TESTS ON THE NETLIST
# The C++ testbench of make test, built on the netlist with the kit's cell models and the
# macro models. The bound checkers name RTL signals and stay out.
GATE_TB_BUILD := $(GATE_DIR)/tb
GATE_TB := $(GATE_TB_BUILD)/V$(GATE_TOP)
GATE_RESULTS := $(GATE_DIR)/results
GATE_TB_STAMP := $(GATE_TB_BUILD)/netlist.sha256

# The copy of the stamp changes only with the netlist, so the testbench is built again exactly
# when the netlist is new, even where gate-check holds the proof stamp as old.
$(GATE_TB_STAMP): gate-netlist-stamp
	@true

gate-netlist-stamp: $(PROOF_STAMP)
	@mkdir -p $(GATE_TB_BUILD)
	@cmp -s $(PROOF_STAMP) $(GATE_TB_STAMP) || cp $(PROOF_STAMP) $(GATE_TB_STAMP)

$(GATE_TB): $(GATE_TB_STAMP) $(GATE_TB_DEPENDS) $(GATE_MACROS_F) \
	$(filter-out -% +%,$(shell cat $(GATE_MACROS_F) 2>/dev/null))
	$(call check_stamp,$(SYNTH_NETLIST))
	@mkdir -p $(GATE_TB_BUILD)
	poppy verilate $(SIM_FLAGS) -j $(JOBS) --top-module $(GATE_TOP) \
	  -Mdir $(GATE_TB_BUILD)/obj -o $(abspath $@) \
	  -CFLAGS '$(GATE_TB_CFLAGS)' \
	  $(GATE_STDCELLS) -f $(GATE_MACROS_F) $(SYNTH_NETLIST) \
	  $(abspath $(GATE_TB_SOURCES)) >$(GATE_TB_BUILD)/build.log 2>&1 || \
	  { tail -20 $(GATE_TB_BUILD)/build.log; echo "FAIL: the netlist testbench did not build"; exit 1; }

$(GATE_RESULTS)/%.result: $(GATE_TB)
	@mkdir -p $(@D)
	@name=$(call test_name,$*); seed=$(call test_seed,$*); log=$(GATE_RESULTS)/$*.log; \
	start=$$(date +%s); \
	timeout $(GATE_TEST_TIMEOUT) $(GATE_TB) --test $$name --seed $$seed \
	  $(call gate_test_args,$(call test_name,$*),$*) \
	  </dev/null >$$log 2>&1; code=$$?; elapsed=$$(( $$(date +%s) - start )); \
	if [ $$code -eq 0 ] && grep -qx "PASS $$name" $$log && ! grep -q '^FAIL' $$log; then \
	  echo "PASS $* on the netlist ($$elapsed s)" >$@; \
	elif [ $$code -eq 124 ]; then \
	  echo "FAIL $* on the netlist: wall-clock timeout after $(GATE_TEST_TIMEOUT) s" >$@; \
	else \
	  reason=$$(grep -m1 '^FAIL' $$log | sed 's/^FAIL [^:]*: //'); \
	  [ -n "$$reason" ] || reason="exit code $$code without a verdict"; \
	  echo "FAIL $* on the netlist: $$reason" >$@; \
	fi; \
	cat $@

gate-smoke:
	@rm -rf $(GATE_RESULTS); mkdir -p $(GATE_RESULTS)
	@$(MAKE) --no-print-directory $(GATE_HOLD) $(GATE_TB) || \
	  { for entry in $(GATE_TESTS); do echo "FAIL $$entry on the netlist: no testbench"; done; exit 1; }
	@$(MAKE) --no-print-directory $(GATE_HOLD) -k -j$(TEST_JOBS) \
	  $(addprefix $(GATE_RESULTS)/,$(addsuffix .result,$(GATE_TESTS))); \
	passed=$$(cat $(GATE_RESULTS)/*.result 2>/dev/null | grep -c '^PASS'); \
	expected=$(words $(GATE_TESTS)); \
	echo "$$passed of $$expected netlist tests passed"; \
	[ $$passed -eq $$expected ] && [ $$expected -gt 0 ]

# RESET FROM X
# GATE_RESET_NETLIST can name the router's netlist instead.
gate-reset: $(PROOF_STAMP)
	$(call check_stamp,$(SYNTH_NETLIST))
	PLATFORM_DIR=$(PLATFORM_DIR) tools/gate_reset.sh $(GATE_RESET_NETLIST) $(GATE_RESET_BENCH) \
	  $(GATE_RESET_TOP) $(GATE_DIR)/reset $(GATE_MACROS_F) $(GATE_RESET_SEED)

# Every check runs on the netlist of one synthesis, so that one failure does not hide another and
# a change of the RTL in the meantime does not mix two netlists.
gate-check: $(PROOF_STAMP)
	@status=0; \
	for step in eq-synth gate-smoke gate-reset eq-route; do \
	  $(MAKE) --no-print-directory -o $(PROOF_STAMP) GATE_HOLD="-o $(PROOF_STAMP)" $$step || \
	    status=1; \
	done; \
	exit $$status

# LENS CORRECTOR
# The same steps on the corrector's netlist, in $(BUILD)/ldc. GATE_BLOCK reaches every make
# below, so ldc-gate-check also keeps its steps on that netlist.
LDC_GATE_STEPS := synth-proof eq-synth eq-route gate-smoke gate-reset gate-check

.PHONY: $(addprefix ldc-,$(LDC_GATE_STEPS))
$(addprefix ldc-,$(LDC_GATE_STEPS)):
	@$(MAKE) --no-print-directory GATE_BLOCK=ldc $(patsubst ldc-%,%,$@)
