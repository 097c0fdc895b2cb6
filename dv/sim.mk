# TOP-LEVEL SIMULATION
SIM_DIR ?= build/sim
ANT_F ?= rtl/ant.f
SIM_JOBS ?= 4
TEST_JOBS ?= $(JOBS)
MODEL_F ?= dv/model/ant_model_pkg.sv
RTL_INC ?= rtl/include

# Unit checkers bound into the top-level build, by unit name.
UNIT_CHECKED ?= ing dpc mrg me tnr ref csr
UNIT_CHECKERS := $(addprefix dv/checkers/ant_,$(addsuffix _checker.sv,$(UNIT_CHECKED)))
SIM_SOURCES := $(MODEL_F) dv/tb/ant_tb_if.sv dv/tb/ant_tb_pkg.sv \
	dv/checkers/ant_top_checker.sv $(UNIT_CHECKERS) dv/checkers/ant_invariant_checker.sv \
	dv/checkers/ant_cover_checker.sv dv/tb/ant_tb_top.sv
SIM_DEPS := $(wildcard rtl/*/*.v rtl/include/*.vh dv/model/*.sv dv/model/*.svh dv/tb/*.sv \
	dv/tb/*.svh dv/checkers/*.sv) $(ANT_F)
SIM_BIN := $(SIM_DIR)/obj/Vant_tb_top

# At -Os gcc spent over 20 minutes on one generated function of the design, so functions are
# split and the fast path is built at -O1, which builds in about two minutes.
VERILATOR_SIM_FLAGS := --binary --timing --assert --timescale 1ns/1ps -j $(SIM_JOBS) \
	--output-split 20000 --output-split-cfuncs 2000 -MAKEFLAGS OPT_FAST=-O1 \
	--x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
	-I$(RTL_INC) -Idv/tb -Idv/model \
	--top-module ant_tb_top -Mdir $(SIM_DIR)/obj -o Vant_tb_top

.PHONY: sim test

sim: $(SIM_BIN)

# Mutants rebuild this build from the compiler cache. Each generated file is compiled on its
# own, so a mutant recompiles only the few files its line changes. Grouped files would build
# in a third of the processor time but miss the cache as a whole.
SIM_OUTPUT_GROUPS ?= 0

$(SIM_BIN): $(SIM_DEPS)
	@mkdir -p $(SIM_DIR)
	verilator $(VERILATOR_SIM_FLAGS) --output-groups $(SIM_OUTPUT_GROUPS) -f $(ANT_F) $(SIM_SOURCES) \
		> $(SIM_DIR)/build.log 2>&1 || (tail -40 $(SIM_DIR)/build.log; exit 1)

# The test list is the main list followed by the list of each test area.
TEST_LISTS := dv/tests/tests.txt $(sort $(wildcard dv/tests/area_*.txt))
TEST_LIST := $(SIM_DIR)/tests_all.txt

.PHONY: $(TEST_LIST)
$(TEST_LIST):
	@mkdir -p $(SIM_DIR)
	cat $(TEST_LISTS) > $@

# COVERAGE BUILD
# The same sources with line, branch and cover point counters. The test list runs on this build,
# so one pass gives the verdicts and the coverage data. The testbench and model get no line
# points, so they run at full speed. The checkers keep theirs for their cover points, and the
# report counts lines and branches of rtl/ only.
COV_DIR ?= $(BUILD)/cov
COV_BIN := $(COV_DIR)/obj/Vant_tb_top
COV_FLAGS := $(patsubst $(SIM_DIR)/obj,$(COV_DIR)/obj,$(VERILATOR_SIM_FLAGS)) \
	--coverage-line --coverage-user $(COV_DIR)/tb_off.vlt
COV_TB_OFF := `verilator_config\ncoverage_off -file "dv/tb/*"\ncoverage_off -file "dv/model/*"\n

.PHONY: sim-cov

sim-cov: $(COV_BIN)

$(COV_BIN): $(SIM_DEPS) dv/sim.mk
	@mkdir -p $(COV_DIR)
	@printf '$(COV_TB_OFF)' > $(COV_DIR)/tb_off.vlt
	verilator $(COV_FLAGS) -f $(ANT_F) $(SIM_SOURCES) > $(COV_DIR)/build.log 2>&1 || \
		(tail -40 $(COV_DIR)/build.log; exit 1)
	@touch $@

# TEST LIST
# TEST_COVERAGE=0 runs the list on the plain build and leaves no coverage data. The runs named
# in TEST_FIRST start first because they are the longest, and every other run keeps its place.
TEST_COVERAGE ?= 1
TEST_FIRST ?= fault_recovery me_full_width me_enable_toggle throughput_4k
TEST_LOGS := $(SIM_DIR)/logs
COV_DATA := $(COV_DIR)/dat
TEST_BIN := $(if $(filter 1,$(TEST_COVERAGE)),$(COV_BIN),$(SIM_BIN))

test: $(TEST_BIN) $(TEST_LIST)
	@rm -rf $(COV_DATA)
	TEST_FIRST="$(TEST_FIRST)" bash dv/tests/run_tests.sh $(TEST_BIN) $(TEST_LOGS) $(TEST_LIST) \
		dv/tests/known_failing.txt $(TEST_JOBS) $(if $(filter 1,$(TEST_COVERAGE)),$(COV_DATA))

# REDUCED-SIZE INGRESS
# The same testbench with ANT_REDUCED, the 6-line stagger and 30-slot pool of the ingress layout.
# The ingress unit testbench of that build runs after the tests, and either failing fails the
# target. It is made through a second make because unit.mk is read after this file.
REDUCED_SIM_DIR ?= build/sim_reduced
REDUCED_SIM_BIN := $(REDUCED_SIM_DIR)/obj/Vant_tb_top
REDUCED_SIM_FLAGS := $(subst $(SIM_DIR)/obj,$(REDUCED_SIM_DIR)/obj,$(VERILATOR_SIM_FLAGS)) \
	+define+ANT_REDUCED
REDUCED_TESTS ?= dv/tests/reduced.txt

.PHONY: sim-reduced test-reduced

sim-reduced: $(REDUCED_SIM_BIN)

$(REDUCED_SIM_BIN): $(SIM_DEPS)
	@mkdir -p $(REDUCED_SIM_DIR)
	verilator $(REDUCED_SIM_FLAGS) -f $(ANT_F) $(SIM_SOURCES) > $(REDUCED_SIM_DIR)/build.log 2>&1 || \
		(tail -40 $(REDUCED_SIM_DIR)/build.log; exit 1)

test-reduced: $(REDUCED_SIM_BIN)
	status=0; \
	bash dv/tests/run_tests.sh $(REDUCED_SIM_BIN) $(REDUCED_SIM_DIR)/logs $(REDUCED_TESTS) \
		dv/tests/known_failing.txt $(TEST_JOBS) || status=1; \
	$(MAKE) --no-print-directory unit-ing-reduced || status=1; \
	exit $$status

# DENOISING FIGURES
# Each sequence of make_scene.py runs through the block once, at the reset values of every
# register apart from the scene's own settings and tables. A failed test, a sequence psnr.py
# cannot read or a missed target stops the target, unless the miss is listed in PSNR_KNOWN.
# A listed check that passes fails too, so the list has to shrink with the misses. PSNR_ARGS
# passes denoiser settings to the test for exploration, for example +OCC=64 or +DPC_THR=512.
PSNR_DIR ?= $(SIM_DIR)/psnr
PSNR_ARGS ?=
PSNR_KNOWN ?= dv/accuracy/psnr_known_misses.txt
PSNR_SEQUENCES := static static_smooth moving moving_fast
PSNR_JOBS ?= 2

.PHONY: psnr psnr-runs

# The sequences run side by side, and their results are read one after the other.
psnr-runs: $(SIM_BIN) psnr-scenes
	@printf '%s\n' $(PSNR_SEQUENCES) | xargs -P $(PSNR_JOBS) -I {} sh -c ' \
	  rm -rf $(PSNR_DIR)/{}; mkdir -p $(PSNR_DIR)/{}; \
	  $(SIM_BIN) +TEST=denoise_psnr +SEED=1 +verilator+seed+1 +verilator+rand+reset+2 \
	    +SCENE=$(ACC_DIR)/scenes/{} +RESULTS=$(PSNR_DIR)/{} +PATH_DIR=$(PSNR_DIR)/{} \
	    $(PSNR_ARGS) > $(PSNR_DIR)/{}.log 2>&1; true'

psnr: psnr-runs
	@for name in $(PSNR_SEQUENCES); do \
	  if ! grep -q "^TEST PASSED" $(PSNR_DIR)/$$name.log; then \
	    echo "$$name: the test failed"; \
	    grep -m3 -E "ERROR|TEST FAILED|%Error" $(PSNR_DIR)/$$name.log; exit 1; fi; \
	  $(ACC_PYTHON) dv/accuracy/psnr.py --results $(PSNR_DIR)/$$name \
	    $(if $(wildcard $(PSNR_KNOWN)),--known $(PSNR_KNOWN) --name $$name) $(ACC_DIR)/scenes/$$name \
	    > $(PSNR_DIR)/$$name.txt 2>&1; \
	  echo "== $$name"; cat $(PSNR_DIR)/$$name.txt; \
	  if ! grep -qE "^[0-9]+ passed, [0-9]+ failed" $(PSNR_DIR)/$$name.txt || \
	    grep -q "cannot read" $(PSNR_DIR)/$$name.txt; then exit 1; fi; \
	done
	@for name in $(PSNR_SEQUENCES); do \
	  grep -h -E "static gain|moving region|spatial path" $(PSNR_DIR)/$$name.txt | sed "s/^/$$name: /"; \
	done
	@if grep -q -E "^[0-9]+ passed, [1-9][0-9]* failed" \
	  $(addprefix $(PSNR_DIR)/,$(addsuffix .txt,$(PSNR_SEQUENCES))); then \
	  echo "psnr: a check failed that is not a listed known miss, or a listing is stale"; exit 1; fi
