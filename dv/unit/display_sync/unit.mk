DISPLAY_SYNC_UNIT_VERILATE ?= $(or $(SIM_VERILATE),verilator)
DISPLAY_SYNC_UNIT_DIR := $(or $(BUILD),build)/unit_display_sync
DISPLAY_SYNC_UNIT_SEED ?= 1

DISPLAY_SYNC_UNIT_RTL := rtl/atw_sync.v rtl/atw_display_sync.v
DISPLAY_SYNC_UNIT_CHK := rtl/chk/atw_display_sync_chk.sv
DISPLAY_SYNC_UNIT_TB := dv/unit/display_sync/tb_display_sync.cpp
DISPLAY_SYNC_UNIT_BIN := $(DISPLAY_SYNC_UNIT_DIR)/obj/tb_display_sync

# Runs are NAME:PLUSARGS, with commas between plusargs. Periods are in ps.
# slower: display clock slower than clk, phase drifting with the period ratio
# pixel: a 148.5 MHz pixel clock, 1080p at 60 Hz
# faster: display clock about twice as fast as clk
# locked: the same period as clk with no jitter, so the edges never drift apart
# burst: lines of three display cycles, so events meet a busy handshake
DISPLAY_SYNC_UNIT_RUNS ?= \
	slower:+display_ps=3001,+line_cycles=24,+frame_lines=1125,+frames=6 \
	pixel:+display_ps=6734,+line_cycles=16,+frame_lines=1125,+frames=5 \
	faster:+display_ps=1201,+line_cycles=64,+frame_lines=1125,+frames=6 \
	locked:+display_ps=2353,+jitter_ps=0,+line_cycles=32,+frame_lines=600,+frames=6,+resets=10 \
	burst:+display_ps=1009,+line_cycles=3,+frame_lines=700,+frames=8,+coalesce=1
DISPLAY_SYNC_UNIT_NAMES := $(foreach run,$(DISPLAY_SYNC_UNIT_RUNS),$(firstword $(subst :, ,$(run))))
DISPLAY_SYNC_UNIT_RESULTS := $(foreach name,$(DISPLAY_SYNC_UNIT_NAMES),$(DISPLAY_SYNC_UNIT_DIR)/$(name)/result)
display_sync_args = $(subst $(comma), ,$(word 2,$(subst :, ,$(filter $(1):%,$(DISPLAY_SYNC_UNIT_RUNS)))))
comma := ,

.PHONY: unit_display_sync
unit_display_sync: $(DISPLAY_SYNC_UNIT_RESULTS)
	@failed=0; \
	for name in $(DISPLAY_SYNC_UNIT_NAMES); do \
	  grep -qx 'PASS' $(DISPLAY_SYNC_UNIT_DIR)/$$name/result || failed=1; \
	done; \
	if [ $$failed -eq 0 ]; then echo "PASS unit_display_sync"; else echo "FAIL unit_display_sync"; exit 1; fi

$(DISPLAY_SYNC_UNIT_BIN): $(DISPLAY_SYNC_UNIT_RTL) $(DISPLAY_SYNC_UNIT_CHK) $(DISPLAY_SYNC_UNIT_TB) \
		dv/unit/display_sync/unit.mk
	@mkdir -p $(DISPLAY_SYNC_UNIT_DIR)
	@$(DISPLAY_SYNC_UNIT_VERILATE) --cc --exe --build -Wall --assert --x-initial unique \
	  --top-module atw_display_sync -CFLAGS "-std=c++17 -O2" \
	  --Mdir $(abspath $(DISPLAY_SYNC_UNIT_DIR))/obj -o tb_display_sync \
	  $(DISPLAY_SYNC_UNIT_RTL) $(DISPLAY_SYNC_UNIT_CHK) $(abspath $(DISPLAY_SYNC_UNIT_TB)) \
	  >$(DISPLAY_SYNC_UNIT_DIR)/build.log 2>&1 || \
	  { echo "FAIL unit_display_sync: no build (see $(DISPLAY_SYNC_UNIT_DIR)/build.log)"; \
	    tail -n 20 $(DISPLAY_SYNC_UNIT_DIR)/build.log; exit 1; }

# Every run writes a result, so that one failure does not hide the others.
$(DISPLAY_SYNC_UNIT_DIR)/%/result: $(DISPLAY_SYNC_UNIT_BIN)
	@mkdir -p $(@D)
	@$(DISPLAY_SYNC_UNIT_BIN) +seed=$(DISPLAY_SYNC_UNIT_SEED) $(call display_sync_args,$*) \
	  </dev/null >$(@D)/run.log 2>&1; \
	code=$$?; grep '^display_sync' $(@D)/run.log; \
	if [ $$code -eq 0 ] && [ "$$(tail -n 1 $(@D)/run.log)" = PASS ]; then \
	  echo PASS >$@; \
	else \
	  echo FAIL >$@; echo "FAIL unit_display_sync $*: exit code $$code"; tail -n 20 $(@D)/run.log; \
	fi
