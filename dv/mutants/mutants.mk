# RTL MUTATION CAMPAIGN
# Every row of the table runs against its own copy of rtl/. Each test named in the table must
# first pass on the unchanged RTL, or its rows cannot be judged.
MUTANT_TABLE ?= dv/mutants/mutants.tsv
MUTANT_DIR = $(abspath $(or $(BUILD),build))/mutants
MUTANT_JOBS ?= 4
MUTANT_WAIVERS_MAX := 2

mutant_rows = awk -F'\t' '!/^\#/ && $$1 != "id" && NF' $(MUTANT_TABLE)
MUTANT_IDS = $(shell $(mutant_rows) | cut -f1)
MUTANT_TESTS = $(sort $(shell $(mutant_rows) | cut -f9))
baseline_id = baseline-$(subst @,+,$(1))

.PHONY: mutants mutant-baselines mutant-runs

mutants:
	@rm -rf $(MUTANT_DIR); mkdir -p $(MUTANT_DIR)
	@$(MAKE) --no-print-directory -k -j$(MUTANT_JOBS) mutant-baselines; true
	@$(MAKE) --no-print-directory -k -j$(MUTANT_JOBS) mutant-runs; true
	@status=0; \
	for test in $(MUTANT_TESTS); do \
	  id=baseline-$$(echo $$test | tr @ +); \
	  grep -q '^[^ ]* PASS' $(MUTANT_DIR)/$$id/result 2>/dev/null || \
	    { echo "baseline of $$test did not pass, so its rows are not judged"; status=1; }; \
	done; \
	$(mutant_rows) | while IFS= read -r row; do \
	  id=$$(printf '%s\n' "$$row" | cut -f1); waiver=$$(printf '%s\n' "$$row" | cut -f10); \
	  result=$$(cut -d' ' -f2 $(MUTANT_DIR)/$$id/result 2>/dev/null || echo MISSING); \
	  echo "$$id $$result $${waiver:+(waived)}"; \
	done >$(MUTANT_DIR)/summary; \
	killed=$$(grep -c ' KILLED' $(MUTANT_DIR)/summary); \
	survived=$$(grep -c ' SURVIVED' $(MUTANT_DIR)/summary); \
	not_built=$$(grep -c ' NOT_BUILT' $(MUTANT_DIR)/summary); \
	echo "$$killed killed, $$survived survived, $$not_built not built"; \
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
	@MUTANT_BUILD=$(MUTANT_DIR) dv/mutants/run.sh --baseline $(subst +,@,$*)

$(MUTANT_DIR)/%/result:
	@MUTANT_BUILD=$(MUTANT_DIR) dv/mutants/run.sh $*
