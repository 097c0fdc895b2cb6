# CODE COVERAGE
# Include after dv/sim.mk, whose sources and flags this build reuses.
COV_DIR ?= $(BUILD)/cov
COV_JOBS ?= 4
COV_TIMEOUT ?= 600
COV_TESTS ?= $(TEST_LIST)
COV_WAIVERS ?= dv/coverage_waivers.txt
COV_BIN = $(COV_DIR)/obj/Vant_tb_top

# The testbench and model get no line points, so they run at full speed. The checkers keep theirs
# for their cover points, and the report counts lines and branches of rtl/ only.
COV_FLAGS = $(patsubst $(SIM_DIR)/obj,$(COV_DIR)/obj,$(VERILATOR_SIM_FLAGS)) \
	--coverage-line --coverage-user $(COV_DIR)/tb_off.vlt
COV_TB_OFF = `verilator_config\ncoverage_off -file "dv/tb/*"\ncoverage_off -file "dv/model/*"\n

.PHONY: coverage

$(COV_BIN): $(SIM_DEPS) dv/coverage.mk
	@test -n "$(VERILATOR_SIM_FLAGS)" || (echo "coverage: dv/sim.mk not included"; exit 1)
	@mkdir -p $(COV_DIR)
	@printf '$(COV_TB_OFF)' > $(COV_DIR)/tb_off.vlt
	verilator $(COV_FLAGS) -f $(ANT_F) $(SIM_SOURCES) > $(COV_DIR)/build.log 2>&1 || \
		(tail -40 $(COV_DIR)/build.log; exit 1)
	@touch $@

# Every run of the test list writes its own data file. A run without one stops the target, a
# failed test only shows in the report.
coverage: $(COV_BIN) $(TEST_LIST)
	@command -v verilator_coverage > /dev/null || (echo "coverage: no verilator_coverage"; exit 1)
	@rm -rf $(COV_DIR)/dat $(COV_DIR)/logs $(COV_DIR)/annotate $(COV_DIR)/merged.dat
	@mkdir -p $(COV_DIR)/dat $(COV_DIR)/logs
	@start=$$(date +%s); \
	grep -v '^\s*#' $(COV_TESTS) | grep -v '^\s*$$' | while read -r name seeds; do \
	  for seed in $$seeds; do echo "$$name $$seed"; done; \
	done | xargs -P $(COV_JOBS) -n 2 bash -c 'timeout $(COV_TIMEOUT) $(COV_BIN) +TEST=$$0 \
	  +SEED=$$1 +verilator+seed+$$1 +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(COV_DIR)/dat/$$0_$$1.dat > $(COV_DIR)/logs/$$0_$$1.log 2>&1; \
	  echo $$? > $(COV_DIR)/logs/$$0_$$1.status'; \
	echo "coverage: runs took $$(( $$(date +%s) - start )) s"
	@ls $(COV_DIR)/dat/*.dat > /dev/null 2>&1 || (echo "coverage: no data file written"; exit 1)
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/dat/*.dat
	@verilator_coverage --annotate $(COV_DIR)/annotate --annotate-all --annotate-min 1 \
		$(COV_DIR)/merged.dat > $(COV_DIR)/annotate.log 2>&1 || \
		(tail -5 $(COV_DIR)/annotate.log; exit 1)
	python3 scripts/coverage_report.py --data $(COV_DIR)/merged.dat \
		--summary $(COV_DIR)/annotate.log --tests $(COV_TESTS) --runs $(COV_DIR)/logs \
		--dat-dir $(COV_DIR)/dat --known dv/tests/known_failing.txt --waivers $(COV_WAIVERS) --target 90 \
		--uncovered $(COV_DIR)/uncovered.txt
