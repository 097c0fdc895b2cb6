# INPUT UNIT TESTBENCH
LTM_UNIT_IN_DIR   := $(BUILD)/ltm_unit_in
LTM_UNIT_IN_BIN   := $(LTM_UNIT_IN_DIR)/Vant_ltm_in_tb
LTM_UNIT_IN_JOBS  ?= 2
LTM_UNIT_IN_FLAGS := --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal \
	-Wno-lint -Wno-style -CFLAGS -O1 -j $(LTM_UNIT_IN_JOBS)

# test:seed
LTM_UNIT_IN_RUNS ?= full_rate:1 all_widths:1 faults_small:1 faults_small:2 faults_small:3 \
	faults_legal:1 faults_legal:2 long_stall:1 long_stall:2 \
	long_line_no_room:1 long_line_no_room:2 reset:1 reset:2

$(LTM_UNIT_IN_BIN): $(wildcard rtl/ltm/ant_ltm_in*.v rtl/include/ant_ltm_*.vh \
		dv/ltm/unit/in/* dv/ltm/checkers/ant_ltm_in_checker.sv)
	@mkdir -p $(LTM_UNIT_IN_DIR)
	$(VERILATOR) $(LTM_UNIT_IN_FLAGS) --top-module ant_ltm_in_tb -f dv/ltm/unit/in/tb.f \
		-Mdir $(LTM_UNIT_IN_DIR) -o Vant_ltm_in_tb > $(LTM_UNIT_IN_DIR)/build.log 2>&1 \
		|| (tail -30 $(LTM_UNIT_IN_DIR)/build.log; exit 1)

.PHONY: ltm-unit-in
ltm-unit-in: $(LTM_UNIT_IN_BIN)
	bash dv/ltm/unit/in/run.sh $(LTM_UNIT_IN_BIN) $(LTM_UNIT_IN_DIR) "$(LTM_UNIT_IN_RUNS)"
