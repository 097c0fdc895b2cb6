# GRID BUILDER UNIT TESTBENCH
LTM_UNIT_GRID_DIR   := $(BUILD)/ltm_unit/grid
LTM_UNIT_GRID_BIN   := $(LTM_UNIT_GRID_DIR)/Vtb_ltm_grid
LTM_UNIT_GRID_SEEDS ?= 1 2 3 4 5 6
# The reference loops must not be unrolled, or the generated code takes long to compile.
LTM_UNIT_GRID_FLAGS := --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal \
	-Wno-lint -Wno-style -CFLAGS -O1 --output-split 20000 --unroll-count 4 -j $(or $(SIM_JOBS),2)

$(LTM_UNIT_GRID_BIN): $(wildcard rtl/ltm/ant_ltm_grid*.v rtl/include/ant_ltm*.vh dv/ltm/unit/grid/* \
		dv/ltm/checkers/ant_ltm_grid_checker.sv)
	@mkdir -p $(LTM_UNIT_GRID_DIR)
	$(VERILATOR) $(LTM_UNIT_GRID_FLAGS) --top-module tb_ltm_grid -f dv/ltm/unit/grid/tb.f \
		-Mdir $(LTM_UNIT_GRID_DIR) -o Vtb_ltm_grid > $(LTM_UNIT_GRID_DIR)/build.log 2>&1 \
		|| (tail -30 $(LTM_UNIT_GRID_DIR)/build.log; exit 1)

.PHONY: ltm-unit-grid
ltm-unit-grid: $(LTM_UNIT_GRID_BIN)
	bash dv/unit/run_unit.sh ltm_grid $(LTM_UNIT_GRID_BIN) $(LTM_UNIT_GRID_DIR) "$(LTM_UNIT_GRID_SEEDS)"
