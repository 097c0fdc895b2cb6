# LOCAL TONE MAPPER SIMULATION
# The class-based testbench with every checker under dv/ltm/checkers bound into the build.
LTM_SIM_DIR ?= $(BUILD)/ltm_sim
LTM_SIM_JOBS ?= 2
LTM_TEST_JOBS ?= 2
# The main list followed by the list of each test area.
LTM_TEST_LISTS ?= dv/ltm/tests/tests.txt $(sort $(wildcard dv/ltm/tests/area_*.txt))
LTM_TESTS ?= $(LTM_SIM_DIR)/tests_all.txt
LTM_KNOWN ?= dv/ltm/tests/known_failing.txt

LTM_CHECKERS := $(sort $(wildcard dv/ltm/checkers/*.sv))
LTM_SIM_SOURCES := dv/ltm/model/ant_ltm_model_pkg.sv dv/ltm/tb/ant_ltm_tb_if.sv \
	dv/ltm/tb/ant_ltm_tb_pkg.sv $(LTM_CHECKERS) dv/ltm/tb/ant_ltm_tb_top.sv
LTM_SIM_DEPS := $(wildcard rtl/ltm/*.v rtl/common/*.v rtl/include/ant_ltm_*.vh \
	dv/ltm/model/*.sv dv/ltm/model/*.svh dv/ltm/tb/*.sv dv/ltm/tb/*.svh) $(LTM_CHECKERS) $(LTM_F)
LTM_SIM_BIN := $(LTM_SIM_DIR)/obj/Vant_ltm_tb_top

LTM_SIM_FLAGS := --binary --timing --assert --timescale 1ns/1ps -j $(LTM_SIM_JOBS) \
	--output-split 20000 --output-split-cfuncs 2000 -MAKEFLAGS OPT_FAST=-O1 \
	--x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
	-Irtl/include -Idv/ltm/tb -Idv/ltm/model \
	--top-module ant_ltm_tb_top -Mdir $(LTM_SIM_DIR)/obj -o Vant_ltm_tb_top

.PHONY: ltm-sim ltm-test

ltm-sim: $(LTM_SIM_BIN)

$(LTM_SIM_BIN): $(LTM_SIM_DEPS)
	@mkdir -p $(LTM_SIM_DIR)
	verilator $(LTM_SIM_FLAGS) -f $(LTM_F) $(LTM_SIM_SOURCES) > $(LTM_SIM_DIR)/build.log 2>&1 || \
		(tail -40 $(LTM_SIM_DIR)/build.log; exit 1)

.PHONY: $(LTM_SIM_DIR)/tests_all.txt
$(LTM_SIM_DIR)/tests_all.txt:
	@mkdir -p $(LTM_SIM_DIR)
	cat $(LTM_TEST_LISTS) > $@

ltm-test: $(LTM_SIM_BIN) $(LTM_TESTS)
	bash dv/tests/run_tests.sh $(LTM_SIM_BIN) $(LTM_SIM_DIR)/logs $(LTM_TESTS) $(LTM_KNOWN) \
		$(LTM_TEST_JOBS)

# FULL FRAME
# Two 3840 x 2160 frames through the block against the model, outside CI for its run time.
.PHONY: ltm-full-frame
ltm-full-frame: $(LTM_SIM_BIN)
	@mkdir -p $(LTM_SIM_DIR)/logs
	$(LTM_SIM_BIN) +TEST=ltm_full_frame +SEED=1 +MAX_CYCLES=5000000 +verilator+seed+1 +verilator+rand+reset+2 \
		> $(LTM_SIM_DIR)/logs/ltm_full_frame_1.log 2>&1; \
	grep -q "^TEST PASSED" $(LTM_SIM_DIR)/logs/ltm_full_frame_1.log && \
	! grep -qE "%Error|Assertion failed" $(LTM_SIM_DIR)/logs/ltm_full_frame_1.log && \
	echo "1 passed, 0 failed" || { tail -5 $(LTM_SIM_DIR)/logs/ltm_full_frame_1.log; echo "0 passed, 1 failed"; exit 1; }
