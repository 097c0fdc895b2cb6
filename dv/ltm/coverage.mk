# LOCAL TONE MAPPER CODE COVERAGE
# Include after dv/ltm/sim.mk, whose sources, flags and test lists this build reuses.
LTM_COV_DIR ?= $(BUILD)/ltm_cov
LTM_COV_JOBS ?= 2
LTM_COV_TIMEOUT ?= 900
LTM_COV_WAIVERS ?= dv/ltm/coverage_waivers.txt
LTM_COV_TARGET := 90
LTM_COV_BIN := $(LTM_COV_DIR)/obj/Vant_ltm_tb_top

# The testbench and model get no line points, so they run at full speed. The checkers keep theirs
# for their cover points, and the report counts lines and branches of rtl/ only.
LTM_COV_FLAGS = $(patsubst $(LTM_SIM_DIR)/obj,$(LTM_COV_DIR)/obj,$(LTM_SIM_FLAGS)) \
	--coverage-line --coverage-user $(LTM_COV_DIR)/tb_off.vlt
LTM_COV_TB_OFF = `verilator_config\ncoverage_off -file "dv/ltm/tb/*"\ncoverage_off -file "dv/ltm/model/*"\n

.PHONY: ltm-coverage ltm-coverage-build

ltm-coverage-build: $(LTM_COV_BIN)

$(LTM_COV_BIN): $(LTM_SIM_DEPS) dv/ltm/coverage.mk
	@test -n "$(LTM_SIM_FLAGS)" || (echo "ltm-coverage: dv/ltm/sim.mk not included"; exit 1)
	@mkdir -p $(LTM_COV_DIR)
	@printf '$(LTM_COV_TB_OFF)' > $(LTM_COV_DIR)/tb_off.vlt
	verilator $(LTM_COV_FLAGS) -f $(LTM_F) $(LTM_SIM_SOURCES) > $(LTM_COV_DIR)/build.log 2>&1 || \
		(tail -40 $(LTM_COV_DIR)/build.log; exit 1)
	@touch $@

# The same list as ltm-test, each run once on its fixed seeds. Every run writes its own data
# file, and the report fails a run without one unless the test is a known failure.
ltm-coverage: $(LTM_COV_BIN) $(LTM_TESTS)
	@command -v verilator_coverage > /dev/null || (echo "ltm-coverage: no verilator_coverage"; exit 1)
	@rm -rf $(LTM_COV_DIR)/dat $(LTM_COV_DIR)/logs $(LTM_COV_DIR)/annotate $(LTM_COV_DIR)/merged.dat
	@mkdir -p $(LTM_COV_DIR)/dat $(LTM_COV_DIR)/logs
	@start=$$(date +%s); \
	grep -v '^\s*#' $(LTM_TESTS) | grep -v '^\s*$$' | while read -r name seeds; do \
	  for seed in $$seeds; do echo "$$name $$seed"; done; \
	done | xargs -P $(LTM_COV_JOBS) -n 2 bash -c 'timeout $(LTM_COV_TIMEOUT) $(LTM_COV_BIN) \
	  +TEST=$$0 +SEED=$$1 +verilator+seed+$$1 +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(LTM_COV_DIR)/dat/$$0_$$1.dat > $(LTM_COV_DIR)/logs/$$0_$$1.log 2>&1; \
	  echo $$? > $(LTM_COV_DIR)/logs/$$0_$$1.status'; \
	echo "ltm-coverage: runs took $$(( $$(date +%s) - start )) s"
	@ls $(LTM_COV_DIR)/dat/*.dat > /dev/null 2>&1 || (echo "ltm-coverage: no data file written"; exit 1)
	verilator_coverage --write $(LTM_COV_DIR)/merged.dat $(LTM_COV_DIR)/dat/*.dat
	@verilator_coverage --annotate $(LTM_COV_DIR)/annotate --annotate-all --annotate-min 1 \
		$(LTM_COV_DIR)/merged.dat > $(LTM_COV_DIR)/annotate.log 2>&1 || \
		(tail -5 $(LTM_COV_DIR)/annotate.log; exit 1)
	python3 scripts/ltm_coverage_report.py --data $(LTM_COV_DIR)/merged.dat \
		--summary $(LTM_COV_DIR)/annotate.log --tests $(LTM_TESTS) --runs $(LTM_COV_DIR)/logs \
		--dat-dir $(LTM_COV_DIR)/dat --known $(LTM_KNOWN) --waivers $(LTM_COV_WAIVERS) \
		--target $(LTM_COV_TARGET) --uncovered $(LTM_COV_DIR)/uncovered.txt
