# Unit test of atw_filter against a reference bilinear blend.
UNIT_VERILATE ?= $(or $(SIM_VERILATE),verilator)
UNIT_FILTER_DIR := $(BUILD)/unit_filter
UNIT_FILTER_SEEDS ?= 1 2 3
UNIT_FILTER_RTL := rtl/atw_skid.v rtl/atw_filter.v
UNIT_FILTER_CHK := rtl/chk/atw_skid_chk.sv rtl/chk/atw_filter_chk.sv

.PHONY: unit_filter

$(UNIT_FILTER_DIR)/tb_filter: $(UNIT_FILTER_RTL) $(UNIT_FILTER_CHK) dv/unit/filter/tb_filter.cpp
	@mkdir -p $(UNIT_FILTER_DIR)
	$(UNIT_VERILATE) --cc --exe --build -Wall --assert -j 2 +incdir+rtl -CFLAGS '-std=c++17 -O2' \
	  --top-module atw_filter -Mdir $(UNIT_FILTER_DIR)/obj -o $(abspath $@) \
	  $(UNIT_FILTER_RTL) $(UNIT_FILTER_CHK) $(abspath dv/unit/filter/tb_filter.cpp)

unit_filter: $(UNIT_FILTER_DIR)/tb_filter
	@status=0; \
	for seed in $(UNIT_FILTER_SEEDS); do \
	  $(UNIT_FILTER_DIR)/tb_filter +seed=$$seed || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS unit_filter"; else echo "FAIL unit_filter"; fi; \
	exit $$status
