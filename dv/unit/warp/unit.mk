# Unit tests of atw_project alone and of atw_warp, each against the reference model in warp_model.h.
UNIT_VERILATE ?= $(or $(SIM_VERILATE),verilator)
UNIT_WARP_DIR := $(BUILD)/unit_warp
UNIT_WARP_SEEDS ?= 1 2 3
UNIT_WARP_RTL := rtl/atw_skid.v rtl/atw_recip_table.v rtl/atw_project.v rtl/atw_warp_walk.v \
	rtl/atw_warp.v
UNIT_WARP_CHK := rtl/chk/atw_skid_chk.sv rtl/chk/atw_warp_chk.sv
UNIT_WARP_FLAGS := --cc --exe --build -Wall --assert -j 2 +incdir+rtl \
	-CFLAGS '-std=c++17 -O2 -I$(abspath dv/unit/warp)'

.PHONY: unit_warp

$(UNIT_WARP_DIR)/tb_project: $(UNIT_WARP_RTL) dv/unit/warp/tb_project.cpp dv/unit/warp/warp_model.h
	@mkdir -p $(UNIT_WARP_DIR)
	$(UNIT_VERILATE) $(UNIT_WARP_FLAGS) --top-module atw_project -Mdir $(UNIT_WARP_DIR)/obj_project \
	  -o $(abspath $@) rtl/atw_recip_table.v rtl/atw_project.v $(abspath dv/unit/warp/tb_project.cpp)

$(UNIT_WARP_DIR)/tb_warp: $(UNIT_WARP_RTL) $(UNIT_WARP_CHK) dv/unit/warp/tb_warp.cpp \
		dv/unit/warp/warp_model.h
	@mkdir -p $(UNIT_WARP_DIR)
	$(UNIT_VERILATE) $(UNIT_WARP_FLAGS) --top-module atw_warp -Mdir $(UNIT_WARP_DIR)/obj_warp \
	  -o $(abspath $@) $(UNIT_WARP_RTL) $(UNIT_WARP_CHK) $(abspath dv/unit/warp/tb_warp.cpp)

# Every seed of both benches runs, and a single failure fails the target.
unit_warp: $(UNIT_WARP_DIR)/tb_project $(UNIT_WARP_DIR)/tb_warp
	@status=0; \
	for seed in $(UNIT_WARP_SEEDS); do \
	  $(UNIT_WARP_DIR)/tb_project +seed=$$seed || status=1; \
	  $(UNIT_WARP_DIR)/tb_warp +seed=$$seed || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS unit_warp"; else echo "FAIL unit_warp"; fi; \
	exit $$status
