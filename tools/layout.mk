# LAYOUT
# The stock OpenROAD-flow-scripts flow with laypnr as its OpenROAD, on the netlist of make
# synth; results in $(BUILD)/pnr.
LAYOUT_DIR := syn/layout
PNR_CORES ?= 4

.PHONY: pnr pnr-only
pnr: synth
	@$(MAKE) --no-print-directory pnr-only

# pnr-only lays out the netlist that make synth left in $(BUILD)/synth.
pnr-only:
	PLATFORM_DIR=$(PLATFORM_DIR) PNR_CORES=$(PNR_CORES) \
	  tools/layout.sh $(TOP) $(BUILD)/synth $(LAYOUT_DIR) $(BUILD)/pnr "$(MACRO_NAMES)"
