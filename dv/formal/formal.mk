# FORMAL
# Every proof is a task of one .sby file in dv/formal, written as NAME:TASK. A proof passes
# only when SymbiYosys ends with PASS; a failure, an error, a timeout or an undecided result
# fails the target.
FORMAL_DIR := dv/formal
FORMAL_BUILD = $(BUILD)/formal
FORMAL_PROOFS ?= wr_retire:prove wr_retire:cover tcache:bmc tcache:cover \
	tcache_queue:prove tcache_queue:cover fetch:prove fetch:cover
# The lens corrector's proofs add their tasks and limits from make includes of their own.
-include $(sort $(wildcard dv/formal/ldc_*.mk))
FORMAL_TIMEOUT ?= 240
# The retirement proof is a single induction step over the whole harness, which one solver call
# takes several minutes to close.
FORMAL_TIMEOUT_wr_retire_prove ?= 600
FORMAL_SBY ?= sby

# Tasks that fail on the present RTL, each a known issue of the README. They still run and are
# reported, and do not fail the target.
FORMAL_KNOWN_FAILURES ?=

# Proofs run FORMAL_JOBS at a time, each solver on one core, and their verdicts are printed in
# list order. An empty list fails, since it proves nothing.
FORMAL_JOBS ?= $(shell n=$$(nproc); echo $$(( n > 4 ? 4 : n )))
formal_result = $(FORMAL_BUILD)/$(subst :,_,$(1)).result

.PHONY: formal formal-runs
formal:
	@rm -f $(FORMAL_BUILD)/*.result; mkdir -p $(FORMAL_BUILD)
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) formal-runs; true
	@[ -n "$(strip $(FORMAL_PROOFS))" ] || { echo "FAIL formal: no proof in the list"; exit 1; }
	@status=0; \
	for proof in $(FORMAL_PROOFS); do \
	  result=$(FORMAL_BUILD)/$$(echo $$proof | tr : _).result; \
	  if [ -f $$result ]; then cat $$result; else echo "FAIL $$proof: no verdict"; fi; \
	  if ! grep -q '^PASS' $$result 2>/dev/null; then \
	    case " $(FORMAL_KNOWN_FAILURES) " in \
	      *" $$proof "*) echo "  known issue: $$proof fails, listed in FORMAL_KNOWN_FAILURES";; \
	      *) status=1;; \
	    esac; \
	  elif case " $(FORMAL_KNOWN_FAILURES) " in *" $$proof "*) true;; *) false;; esac; then \
	    echo "  known issue $$proof now passes"; \
	  fi; \
	done; \
	exit $$status

formal-runs: $(foreach proof,$(FORMAL_PROOFS),$(call formal_result,$(proof)))

define formal_rule
$(call formal_result,$(1)):
	@name=$(firstword $(subst :, ,$(1))); task=$(word 2,$(subst :, ,$(1))); \
	run=$(FORMAL_BUILD)/$$$${name}_$$$$task; log=$$$$run.log; \
	mode=$$$$(sed -n "s/^$$$$task: *mode *//p" $(FORMAL_DIR)/$$$$name.sby); \
	depth=$$$$(sed -n "s/^$$$$task: *depth *//p" $(FORMAL_DIR)/$$$$name.sby); \
	limit=$(or $(FORMAL_TIMEOUT_$(subst :,_,$(1))),$(FORMAL_TIMEOUT)); \
	start=$$$$(date +%s); \
	timeout $$$$limit $(FORMAL_SBY) -f -d $$$$run $(FORMAL_DIR)/$$$$name.sby $$$$task \
	  >$$$$log 2>&1; code=$$$$?; \
	seconds=$$$$(( $$$$(date +%s) - start )); \
	case $$$$mode in \
	  bmc) scope="bounded, depth $$$$depth";; \
	  cover) scope="every cover reached within $$$$depth steps";; \
	  *) scope="unbounded, induction depth $$$$depth"; \
	     [ -n "$$$$depth" ] || scope="unbounded, property-directed reachability";; \
	esac; \
	if [ $$$$code -eq 0 ] && grep -q 'DONE (PASS, rc=0)' $$$$log; then \
	  echo "PASS $$$$name $$$$task ($$$$scope, $$$${seconds} s)" >$$@; \
	elif [ $$$$code -eq 124 ]; then \
	  echo "FAIL $$$$name $$$$task: timeout after $$$$limit s ($$$$log)" >$$@; \
	else \
	  verdict=$$$$(grep -o 'DONE ([A-Z]*' $$$$log | tail -1 | sed 's/DONE (//'); \
	  { echo "FAIL $$$$name $$$$task: $$$${verdict:-no verdict} ($$$$log)"; \
	    grep -E 'failed assertion|Unreached cover' $$$$log | sed 's/^.*summary: */  /' | head -5; } >$$@; \
	fi
endef
$(foreach proof,$(FORMAL_PROOFS),$(eval $(call formal_rule,$(proof))))

# The lens corrector's proofs alone
.PHONY: ldc-formal
ldc-formal:
	@$(MAKE) --no-print-directory formal FORMAL_PROOFS="$(LDC_FORMAL_PROOFS)"
