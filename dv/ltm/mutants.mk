# TONE MAPPER MUTANTS
# A mutant run builds its own copy of the tree and runs the one test named in its row.
LTM_MUTANT_TABLE ?= dv/mutants/ltm_mutants.tsv
LTM_MUTANT_JOBS ?= 3
LTM_MUTANT_LOG = $(BUILD)/ltm_mutant_$(T)_$(S).log

.PHONY: ltm-mutant-test ltm-mutant-lookup ltm-mutants
ltm-mutant-test: $(LTM_SIM_BIN)
	$(LTM_SIM_BIN) +TEST=$(T) +SEED=$(S) +verilator+seed+$(S) +verilator+rand+reset+2 > $(LTM_MUTANT_LOG) 2>&1; \
	grep -q "^TEST PASSED" $(LTM_MUTANT_LOG) && ! grep -qE "%Error|Assertion failed" $(LTM_MUTANT_LOG)

# Before any mutant runs, the unmutated build looks up every test named in T without running it.
ltm-mutant-lookup: $(LTM_SIM_BIN)
	@status=0; for name in $(T); do \
	  $(LTM_SIM_BIN) +TEST=$$name +TEST_LOOKUP | grep -x "TEST FOUND $$name" || \
	    { echo "TEST MISSING $$name"; status=1; }; \
	done; exit $$status

ltm-mutants:
	python3 scripts/mutants.py --table $(LTM_MUTANT_TABLE) run --jobs $(LTM_MUTANT_JOBS)
