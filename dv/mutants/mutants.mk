# RTL MUTATION CAMPAIGN
# Every row of the table runs against its own copy of rtl/. Each test named in the table must
# first pass on the unchanged RTL, or its rows cannot be judged.
MUTANT_TABLE ?= dv/mutants/mutants.tsv
MUTANT_DIR = $(abspath $(or $(BUILD),build))/mutants
MUTANT_JOBS ?= $(TEST_JOBS)
MUTANT_WAIVERS_MAX := 2
MUTANT_PROOF_TIMEOUT ?= 600

mutant_rows = awk -F'\t' '!/^\#/ && $$1 != "id" && NF' $(MUTANT_TABLE)
MUTANT_IDS = $(shell $(mutant_rows) | cut -f1)
MUTANT_TESTS = $(sort $(shell $(mutant_rows) | cut -f9))
MUTANT_EQY_PROOFS = $(basename $(notdir $(wildcard dv/mutants/eqy/*.eqy)))
MUTANT_MITER_PROOFS = $(basename $(notdir $(wildcard dv/mutants/miter/*.sby)))
MUTANT_PROOFS = $(MUTANT_EQY_PROOFS) $(MUTANT_MITER_PROOFS)
MUTANT_PROOF_DIR = $(MUTANT_DIR)/equivalence
baseline_id = baseline-$(subst @,+,$(1))

.PHONY: mutants mutant-baselines mutant-runs mutant-proofs mutants-equivalence

mutants:
	@rm -rf $(MUTANT_DIR); mkdir -p $(MUTANT_DIR)
	@$(MAKE) --no-print-directory -k -j$(MUTANT_JOBS) mutant-baselines; true
	@$(MAKE) --no-print-directory -k -j$(MUTANT_JOBS) mutant-runs; true
	@$(MAKE) --no-print-directory -k -j$(MUTANT_JOBS) mutant-proofs; true
	@status=0; \
	for test in $(MUTANT_TESTS); do \
	  id=baseline-$$(echo $$test | tr @ +); \
	  grep -q '^[^ ]* PASS' $(MUTANT_DIR)/$$id/result 2>/dev/null || \
	    { echo "baseline of $$test did not pass, so its rows are not judged"; status=1; }; \
	done; \
	$(mutant_rows) | while IFS= read -r row; do \
	  id=$$(printf '%s\n' "$$row" | cut -f1); waiver=$$(printf '%s\n' "$$row" | cut -f10); \
	  result=$$(cut -d' ' -f2 $(MUTANT_DIR)/$$id/result 2>/dev/null || echo MISSING); \
	  proof=$$(cut -d' ' -f2 $(MUTANT_PROOF_DIR)/$$id/result 2>/dev/null); \
	  note=$${waiver:+(waived)}; \
	  [ "$$result $$proof" != "SURVIVED PROVED" ] || note="(equivalent)"; \
	  echo "$$id $$result $$note"; \
	done >$(MUTANT_DIR)/summary; \
	killed=$$(grep -c ' KILLED' $(MUTANT_DIR)/summary); \
	survived=$$(grep -c ' SURVIVED' $(MUTANT_DIR)/summary); \
	not_built=$$(grep -c ' NOT_BUILT' $(MUTANT_DIR)/summary); \
	equivalent=$$(grep -c '(equivalent)' $(MUTANT_DIR)/summary); \
	echo "$$killed killed, $$survived survived ($$equivalent proved equivalent), $$not_built not built"; \
	unwaived=$$(grep ' SURVIVED *$$' $(MUTANT_DIR)/summary | cut -d' ' -f1 | tr '\n' ' '); \
	other=$$(grep -vE ' (KILLED|SURVIVED)' $(MUTANT_DIR)/summary | tr '\n' ';'); \
	waivers=$$(grep -c '(waived)' $(MUTANT_DIR)/summary); \
	[ -z "$$unwaived" ] || { echo "survivors without a waiver: $$unwaived"; status=1; }; \
	[ -z "$$other" ] || { echo "rows without a verdict: $$other"; status=1; }; \
	[ $$waivers -le $(MUTANT_WAIVERS_MAX) ] || \
	  { echo "$$waivers waivers, at most $(MUTANT_WAIVERS_MAX) allowed"; status=1; }; \
	exit $$status

mutant-baselines: $(foreach test,$(MUTANT_TESTS),$(MUTANT_DIR)/$(call baseline_id,$(test))/result)
mutant-runs: $(foreach id,$(MUTANT_IDS),$(MUTANT_DIR)/$(id)/result)

$(MUTANT_DIR)/baseline-%/result:
	@MUTANT_BUILD=$(MUTANT_DIR) MUTANT_SLOTS=$(MUTANT_JOBS) dv/mutants/run.sh --baseline $(subst +,@,$*)

$(MUTANT_DIR)/%/result:
	@MUTANT_BUILD=$(MUTANT_DIR) MUTANT_SLOTS=$(MUTANT_JOBS) dv/mutants/run.sh $*

# EQUIVALENCE PROOFS
# A survivor with a proof in dv/mutants/eqy/ or dv/mutants/miter/ is compared with the unchanged
# RTL, the mutated copy as gate. A proof that fails or runs out of time leaves the row a survivor.
mutant-proofs: $(foreach id,$(MUTANT_PROOFS),$(MUTANT_PROOF_DIR)/$(id)/result)

mutants-equivalence:
	@rm -rf $(MUTANT_PROOF_DIR)
	@$(MAKE) --no-print-directory -k -j$(MUTANT_JOBS) mutant-proofs; true
	@status=0; \
	for id in $(MUTANT_PROOFS); do \
	  grep -q ' PROVED' $(MUTANT_PROOF_DIR)/$$id/result 2>/dev/null || status=1; \
	done; \
	exit $$status

$(MUTANT_PROOF_DIR)/%/result: dv/mutants/eqy/%.eqy
	@MUTANT_BUILD=$(MUTANT_PROOF_DIR) dv/mutants/run.sh --apply $* >/dev/null
	@dir=$(MUTANT_PROOF_DIR)/$*; ln -sfn $(abspath rtl) $$dir/gold; \
	if (cd $$dir && timeout $(MUTANT_PROOF_TIMEOUT) eqy -f -d proof $(abspath $<) \
	      </dev/null >eqy.log 2>&1) && grep -q 'Successfully proved designs equivalent' $$dir/eqy.log; \
	then result=PROVED; else result=NOT_PROVED; fi; \
	echo "$* $$result $$(grep -m1 -E 'Failed to prove|DONE' $$dir/eqy.log | cut -c1-120)" | tee $@

# A miter holds the original module and the mutated one, renamed, and must close by k-induction.
$(MUTANT_PROOF_DIR)/%/result: dv/mutants/miter/%.sby dv/mutants/miter/%_miter.sv
	@MUTANT_BUILD=$(MUTANT_PROOF_DIR) dv/mutants/run.sh --apply $* >/dev/null
	@dir=$(MUTANT_PROOF_DIR)/$*; ln -sfn $(abspath rtl) $$dir/gold; \
	file=$$($(mutant_rows) | awk -F'\t' -v id=$* '$$1 == id { print $$2 }'); \
	module=$$(basename $$file .v); depth=$$(sed -n 's/^depth *//p' $<); \
	sed -E "s/^module $$module\b/module $${module}_mutant/" $$dir/$$file >$$dir/$${module}_mutant.v; \
	cp $< $$dir/$*.sby; start=$$(date +%s); \
	if (cd $$dir && timeout $(MUTANT_PROOF_TIMEOUT) sby -f -d proof $*.sby </dev/null >sby.log 2>&1) && \
	    grep -q 'DONE (PASS, rc=0)' $$dir/sby.log && grep -q 'successful proof by k-induction' $$dir/sby.log; \
	then result=PROVED; else result=NOT_PROVED; fi; \
	echo "$* $$result k-induction at depth $$depth, $$(( $$(date +%s) - start )) s" | tee $@
