# LAYOUT
# The stock OpenROAD-flow-scripts flow with laypnr as its OpenROAD, on the netlist of make
# synth; results in $(BUILD)/pnr.
LAYOUT_DIR := syn/layout
PNR_CORES ?= 4
PNR_CLOCKS := clk=2353 display_clk=4000

.PHONY: pnr pnr-only
pnr: synth
	@$(MAKE) --no-print-directory pnr-only

# pnr-only lays out the netlist that make synth left in $(BUILD)/synth.
pnr-only:
	PLATFORM_DIR=$(PLATFORM_DIR) PNR_CORES=$(PNR_CORES) PNR_CLOCKS="$(PNR_CLOCKS)" \
	  tools/layout.sh $(TOP) $(BUILD)/synth $(LAYOUT_DIR) $(BUILD)/pnr "$(MACRO_NAMES)" \
	  $(SYNTH_SDC)

# LENS CORRECTOR
# The same flow and checks on the netlist of make ldc-synth; results in $(BUILD)/ldc/pnr.
LDC_LAYOUT_DIR := syn/ldc_layout
LDC_PNR_CLOCKS := clk=2353 display_clk=4000

.PHONY: ldc-pnr ldc-pnr-only
ldc-pnr: ldc-synth
	@$(MAKE) --no-print-directory ldc-pnr-only

ldc-pnr-only:
	PLATFORM_DIR=$(PLATFORM_DIR) PNR_CORES=$(PNR_CORES) PNR_CLOCKS="$(LDC_PNR_CLOCKS)" \
	  tools/layout.sh $(LDC_TOP) $(BUILD)/ldc/synth $(LDC_LAYOUT_DIR) $(BUILD)/ldc/pnr \
	  "$(LDC_MACRO_NAMES)" $(LDC_SYNTH_SDC)
