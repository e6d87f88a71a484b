# SETUP ARITHMETIC UNIT TEST
UNIT_SETUP_MATH_BUILD := $(BUILD)/unit_setup_math
UNIT_SETUP_MATH_SIM := $(UNIT_SETUP_MATH_BUILD)/Vatw_setup_math
UNIT_SETUP_MATH_SEEDS ?= 1 2 3
UNIT_SETUP_MATH_VERILATE ?= $(or $(SIM_VERILATE),verilator)
UNIT_SETUP_MATH_RTL := rtl/atw_sf_mul.v rtl/atw_sf_add.v rtl/atw_setup_math_rom.v rtl/atw_setup_math.v \
	rtl/chk/atw_setup_math_chk.sv
UNIT_SETUP_MATH_TB := dv/unit/setup_math/tb_setup_math.cpp
UNIT_SETUP_MATH_DEPENDS := $(UNIT_SETUP_MATH_RTL) $(UNIT_SETUP_MATH_TB) \
	dv/unit/setup_math/setup_reference.h rtl/atw_setup_math.vh rtl/atw_defines.vh

.PHONY: unit_setup_math

unit_setup_math: $(UNIT_SETUP_MATH_SIM)
	@status=0; \
	for seed in $(UNIT_SETUP_MATH_SEEDS); do \
	  $(UNIT_SETUP_MATH_SIM) --seed $$seed || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS unit_setup_math"; else echo "FAIL unit_setup_math"; fi; \
	exit $$status

$(UNIT_SETUP_MATH_SIM): $(UNIT_SETUP_MATH_DEPENDS)
	@mkdir -p $(UNIT_SETUP_MATH_BUILD)
	$(UNIT_SETUP_MATH_VERILATE) --cc --exe --build -Wall --assert -j 2 \
	  --top-module atw_setup_math +incdir+rtl \
	  -Mdir $(UNIT_SETUP_MATH_BUILD)/obj -o $(abspath $@) \
	  -CFLAGS '-std=c++17 -O2 -Wall -I$(abspath dv/unit/setup_math)' \
	  $(UNIT_SETUP_MATH_RTL) $(abspath $(UNIT_SETUP_MATH_TB))
