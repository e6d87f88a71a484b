# RTL MUTATION CAMPAIGN
# The engine and the lens corrector each have a table. Every row runs against its own copy of
# rtl/, and each test named in a table must first pass on the unchanged RTL, or its rows are not
# judged. MUTANT_BLOCKS selects the tables; rows of both share the work folders.
MUTANT_BLOCKS ?= engine ldc
MUTANT_TABLE ?= dv/mutants/mutants.tsv
MUTANT_DIR = $(abspath $(or $(BUILD),build))/mutants
MUTANT_JOBS ?= $(TEST_JOBS)
MUTANT_PROOF_TIMEOUT ?= 600

MUTANT_TABLE_engine = $(abspath $(MUTANT_TABLE))
MUTANT_TABLE_ldc := $(abspath dv/mutants/ldc_mutants.tsv)
MUTANT_DIR_engine = $(MUTANT_DIR)
MUTANT_DIR_ldc = $(MUTANT_DIR)/ldc
MUTANT_WAIVERS_MAX_engine := 2
MUTANT_WAIVERS_MAX_ldc := 2
MUTANT_TITLE_engine := engine
MUTANT_TITLE_ldc := corrector

table_rows = awk -F'\t' '!/^\#/ && $$1 != "id" && NF' $(1)
mutant_ids = $(shell $(call table_rows,$(MUTANT_TABLE_$(1))) | cut -f1)
mutant_tests = $(sort $(shell $(call table_rows,$(MUTANT_TABLE_$(1))) | cut -f9))
mutant_table_of = $(if $(filter $(1),$(call mutant_ids,ldc)),$(MUTANT_TABLE_ldc),$(MUTANT_TABLE_engine))
MUTANT_EQY_PROOFS = $(basename $(notdir $(wildcard dv/mutants/eqy/*.eqy)))
MUTANT_MITER_PROOFS = $(basename $(notdir $(wildcard dv/mutants/miter/*.sby)))
MUTANT_PROOFS = $(MUTANT_EQY_PROOFS) $(MUTANT_MITER_PROOFS)
MUTANT_PROOF_DIR = $(MUTANT_DIR)/equivalence

# A baseline is named after its test, with the characters that are not safe in a file or target
# name replaced, as run.sh does.
baseline_id = baseline-$(subst :,-,$(subst @,.,$(1)))
mutant_env = MUTANT_TABLE=$(MUTANT_TABLE_$(1)) MUTANT_BUILD=$(MUTANT_DIR_$(1)) \
	MUTANT_SLOT_DIR=$(MUTANT_DIR) MUTANT_SLOTS=$(MUTANT_JOBS)
mutant_blocks = $(foreach block,$(MUTANT_BLOCKS),$(MUTANT_TITLE_$(block)):$(MUTANT_TABLE_$(block)):$\
	$(MUTANT_DIR_$(block)):$(MUTANT_WAIVERS_MAX_$(block)))

.PHONY: mutants mutant-baselines mutant-runs mutant-proofs mutants-equivalence

# Each table gets a summary of its own rows, and the target fails on a survivor with neither a
# proof nor a waiver, on any row without a verdict and on more waivers than the table allows.
mutants:
	@rm -rf $(MUTANT_DIR); mkdir -p $(MUTANT_DIR)
	@$(MAKE) --no-print-directory -k -j$(MUTANT_JOBS) mutant-baselines; true
	@$(MAKE) --no-print-directory -k -j$(MUTANT_JOBS) mutant-runs; true
	@$(MAKE) --no-print-directory -k -j$(MUTANT_JOBS) mutant-proofs; true
	@status=0; \
	for block in $(mutant_blocks); do \
	  set -- $$(echo $$block | tr : ' '); title=$$1; table=$$2; dir=$$3; waivers_max=$$4; \
	  for test in $$(awk -F'\t' '!/^\#/ && $$1 != "id" && NF { print $$9 }' $$table | sort -u); do \
	    id=baseline-$$(echo $$test | tr @: .-); \
	    grep -q '^[^ ]* PASS' $$dir/$$id/result 2>/dev/null || \
	      { echo "$$title: baseline of $$test did not pass, so its rows are not judged"; status=1; }; \
	  done; \
	  awk -F'\t' '!/^\#/ && $$1 != "id" && NF' $$table | while IFS= read -r row; do \
	    id=$$(printf '%s\n' "$$row" | cut -f1); waiver=$$(printf '%s\n' "$$row" | cut -f10); \
	    result=$$(cut -d' ' -f2 $$dir/$$id/result 2>/dev/null || echo MISSING); \
	    proof=$$(cut -d' ' -f2 $(MUTANT_PROOF_DIR)/$$id/result 2>/dev/null); \
	    note=$${waiver:+(waived)}; \
	    [ "$$result $$proof" != "SURVIVED PROVED" ] || note="(equivalent)"; \
	    echo "$$id $$result $$note"; \
	  done >$$dir/summary; \
	  killed=$$(grep -c ' KILLED' $$dir/summary); \
	  survived=$$(grep -c ' SURVIVED' $$dir/summary); \
	  not_built=$$(grep -c ' NOT_BUILT' $$dir/summary); \
	  equivalent=$$(grep -c '(equivalent)' $$dir/summary); \
	  waivers=$$(grep -c '(waived)' $$dir/summary); \
	  echo "$$title: $$killed killed, $$survived survived ($$equivalent proved equivalent)," \
	    "$$not_built not built, $$waivers waived"; \
	  unwaived=$$(grep ' SURVIVED *$$' $$dir/summary | cut -d' ' -f1 | tr '\n' ' '); \
	  other=$$(grep -vE ' (KILLED|SURVIVED)' $$dir/summary | tr '\n' ';'); \
	  [ -z "$$unwaived" ] || { echo "$$title: survivors without a waiver: $$unwaived"; status=1; }; \
	  [ -z "$$other" ] || { echo "$$title: rows without a verdict: $$other"; status=1; }; \
	  [ $$waivers -le $$waivers_max ] || \
	    { echo "$$title: $$waivers waivers, at most $$waivers_max allowed"; status=1; }; \
	done; \
	exit $$status

mutant-baselines: $(foreach block,$(MUTANT_BLOCKS),$(foreach test,$(call mutant_tests,$(block)),\
	$(MUTANT_DIR_$(block))/$(call baseline_id,$(test))/result))
mutant-runs: $(foreach block,$(MUTANT_BLOCKS),\
	$(foreach id,$(call mutant_ids,$(block)),$(MUTANT_DIR_$(block))/$(id)/result))

# $(1) block, $(2) test
define mutant_baseline_rule
$(MUTANT_DIR_$(1))/$(call baseline_id,$(2))/result:
	@$(call mutant_env,$(1)) dv/mutants/run.sh --baseline $(2)
endef

# $(1) block
define mutant_row_rule
$(foreach id,$(call mutant_ids,$(1)),$(MUTANT_DIR_$(1))/$(id)/result): $(MUTANT_DIR_$(1))/%/result:
	@$(call mutant_env,$(1)) dv/mutants/run.sh $$*
endef

$(foreach block,$(MUTANT_BLOCKS),\
	$(foreach test,$(call mutant_tests,$(block)),$(eval $(call mutant_baseline_rule,$(block),$(test)))))
$(foreach block,$(MUTANT_BLOCKS),$(eval $(call mutant_row_rule,$(block))))

# EQUIVALENCE PROOFS
# A survivor with a proof in dv/mutants/eqy/ or dv/mutants/miter/ is compared with the unchanged
# RTL, the mutated copy as gate. A proof that fails or runs out of time leaves the row a survivor.
# make mutants runs the proofs of the selected tables' rows, and mutants-equivalence all of them.
MUTANT_SELECTED_PROOFS = $(filter $(foreach block,$(MUTANT_BLOCKS),$(call mutant_ids,$(block))),\
	$(MUTANT_PROOFS))

mutant-proofs: $(foreach id,$(MUTANT_SELECTED_PROOFS),$(MUTANT_PROOF_DIR)/$(id)/result)
	@:

mutants-equivalence:
	@rm -rf $(MUTANT_PROOF_DIR)
	@$(MAKE) --no-print-directory -k -j$(MUTANT_JOBS) MUTANT_BLOCKS="engine ldc" mutant-proofs; true
	@status=0; \
	for id in $(MUTANT_PROOFS); do \
	  grep -q ' PROVED' $(MUTANT_PROOF_DIR)/$$id/result 2>/dev/null || status=1; \
	done; \
	exit $$status

$(MUTANT_PROOF_DIR)/%/result: dv/mutants/eqy/%.eqy
	@MUTANT_TABLE=$(call mutant_table_of,$*) MUTANT_BUILD=$(MUTANT_PROOF_DIR) \
	  dv/mutants/run.sh --apply $* >/dev/null
	@dir=$(MUTANT_PROOF_DIR)/$*; ln -sfn $(abspath rtl) $$dir/gold; \
	if (cd $$dir && timeout $(MUTANT_PROOF_TIMEOUT) eqy -f -d proof $(abspath $<) \
	      </dev/null >eqy.log 2>&1) && grep -q 'Successfully proved designs equivalent' $$dir/eqy.log; \
	then result=PROVED; else result=NOT_PROVED; fi; \
	echo "$* $$result $$(grep -m1 -E 'Failed to prove|DONE' $$dir/eqy.log | cut -c1-120)" | tee $@

# A miter holds the original module and the mutated one, renamed, and must close by k-induction.
$(MUTANT_PROOF_DIR)/%/result: dv/mutants/miter/%.sby dv/mutants/miter/%_miter.sv
	@MUTANT_TABLE=$(call mutant_table_of,$*) MUTANT_BUILD=$(MUTANT_PROOF_DIR) \
	  dv/mutants/run.sh --apply $* >/dev/null
	@dir=$(MUTANT_PROOF_DIR)/$*; ln -sfn $(abspath rtl) $$dir/gold; \
	file=$$($(call table_rows,$(call mutant_table_of,$*)) | awk -F'\t' -v id=$* '$$1 == id { print $$2 }'); \
	module=$$(basename $$file .v); depth=$$(sed -n 's/^depth *//p' $<); \
	sed -E "s/^module $$module\b/module $${module}_mutant/" $$dir/$$file >$$dir/$${module}_mutant.v; \
	cp $< $$dir/$*.sby; start=$$(date +%s); \
	if (cd $$dir && timeout $(MUTANT_PROOF_TIMEOUT) sby -f -d proof $*.sby </dev/null >sby.log 2>&1) && \
	    grep -q 'DONE (PASS, rc=0)' $$dir/sby.log && grep -q 'successful proof by k-induction' $$dir/sby.log; \
	then result=PROVED; else result=NOT_PROVED; fi; \
	echo "$* $$result k-induction at depth $$depth, $$(( $$(date +%s) - start )) s" | tee $@
