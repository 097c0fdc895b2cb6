# CODE COVERAGE
# Include after dv/sim.mk, whose coverage build the test list runs on. The report reads the data
# of the last make test, and a run of the list without its data file stops the target. A failed
# test only shows in the report.
COV_TESTS ?= $(TEST_LIST)
COV_WAIVERS ?= dv/coverage_waivers.txt

.PHONY: coverage

coverage:
	@test -n "$(COV_DATA)" || (echo "coverage: dv/sim.mk not included"; exit 1)
	@command -v verilator_coverage > /dev/null || (echo "coverage: no verilator_coverage"; exit 1)
	@ls $(COV_DATA)/*.dat > /dev/null 2>&1 || \
		(echo "coverage: no data file in $(COV_DATA), make test writes them"; exit 1)
	@test -s $(COV_TESTS) || (echo "coverage: no test list $(COV_TESTS), make test writes it"; exit 1)
	@rm -rf $(COV_DIR)/annotate $(COV_DIR)/merged.dat
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DATA)/*.dat
	@verilator_coverage --annotate $(COV_DIR)/annotate --annotate-all --annotate-min 1 \
		$(COV_DIR)/merged.dat > $(COV_DIR)/annotate.log 2>&1 || \
		(tail -5 $(COV_DIR)/annotate.log; exit 1)
	python3 scripts/coverage_report.py --data $(COV_DIR)/merged.dat \
		--summary $(COV_DIR)/annotate.log --tests $(COV_TESTS) --runs $(TEST_LOGS) \
		--dat-dir $(COV_DATA) --known dv/tests/known_failing.txt --waivers $(COV_WAIVERS) --target 90 \
		--uncovered $(COV_DIR)/uncovered.txt
