TCACHE_UNIT_VERILATE ?= $(or $(SIM_VERILATE),verilator)
TCACHE_UNIT_DIR := $(or $(BUILD),build)/unit_tcache
# KB-ENTRIES-WIDTH, every combination by default
TCACHE_UNIT_CONFIGS ?= $(foreach kb,16 32 64,$(foreach entries,8 32 64,$(foreach width,64 128 256,$(kb)-$(entries)-$(width))))
TCACHE_UNIT_SEED ?= 1
TCACHE_UNIT_PASSES ?= 12

TCACHE_UNIT_RTL := rtl/atw_fifo.v rtl/atw_skid.v rtl/atw_ram_sp.v rtl/atw_ram_1r1w.v \
	$(wildcard rtl/macros/*.v) rtl/atw_tcache_tag.v rtl/atw_tcache_queue.v \
	rtl/atw_tcache_data.v rtl/atw_tcache.v
TCACHE_UNIT_CHK := rtl/chk/atw_tcache_twins_chk.sv rtl/chk/atw_fifo_chk.sv rtl/chk/atw_skid_chk.sv \
	rtl/chk/atw_ram_1r1w_chk.sv rtl/chk/atw_tcache_chk.sv
TCACHE_UNIT_TB := dv/unit/tcache/tb_tcache.cpp
TCACHE_UNIT_RESULTS := $(foreach config,$(TCACHE_UNIT_CONFIGS),$(TCACHE_UNIT_DIR)/$(config)/result)

tcache_kb = $(word 1,$(subst -, ,$(1)))
tcache_entries = $(word 2,$(subst -, ,$(1)))
tcache_width = $(word 3,$(subst -, ,$(1)))
tcache_defines = -DTB_TCACHE_KB=$(call tcache_kb,$(1)) \
	-DTB_MAX_READ_BURSTS=$(call tcache_entries,$(1)) -DTB_AXI_DATA_WIDTH=$(call tcache_width,$(1))

.PHONY: unit_tcache
unit_tcache: $(TCACHE_UNIT_RESULTS)
	@failed=0; \
	for config in $(TCACHE_UNIT_CONFIGS); do \
	  grep -qx 'PASS' $(TCACHE_UNIT_DIR)/$$config/result || failed=1; \
	done; \
	if [ $$failed -eq 0 ]; then echo "PASS unit_tcache"; else echo "FAIL unit_tcache"; exit 1; fi

# Every configuration writes a result, so that one failure does not hide the others.
$(TCACHE_UNIT_DIR)/%/result: $(TCACHE_UNIT_RTL) $(TCACHE_UNIT_CHK) $(TCACHE_UNIT_TB) \
		dv/unit/tcache/unit.mk
	@mkdir -p $(@D)
	@if $(TCACHE_UNIT_VERILATE) --cc --exe --build -Wall --assert -Irtl --top-module atw_tcache \
	    -GTCACHE_KB=$(call tcache_kb,$*) -GMAX_READ_BURSTS=$(call tcache_entries,$*) \
	    -GAXI_DATA_WIDTH=$(call tcache_width,$*) \
	    -CFLAGS "-O2 $(call tcache_defines,$*)" --Mdir $(abspath $(@D))/obj -o tb_tcache \
	    $(TCACHE_UNIT_RTL) $(TCACHE_UNIT_CHK) $(abspath $(TCACHE_UNIT_TB)) >$(@D)/build.log 2>&1; \
	then \
	  $(@D)/obj/tb_tcache +seed=$(TCACHE_UNIT_SEED) +passes=$(TCACHE_UNIT_PASSES) \
	    </dev/null >$(@D)/run.log 2>&1; \
	  code=$$?; grep '^tcache' $(@D)/run.log; \
	  if [ $$code -eq 0 ] && [ "$$(tail -n 1 $(@D)/run.log)" = PASS ]; then \
	    echo PASS >$@; \
	  else \
	    echo FAIL >$@; echo "FAIL unit_tcache $*: exit code $$code"; tail -n 20 $(@D)/run.log; \
	  fi; \
	else \
	  echo FAIL >$@; echo "FAIL unit_tcache $*: no build (see $(@D)/build.log)"; \
	  tail -n 20 $(@D)/build.log; \
	fi
