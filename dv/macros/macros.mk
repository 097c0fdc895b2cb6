# MACRO PATH IN SIMULATION
# The top-level testbench built with the RAM wrappers tiled into the PDK's macros, which are
# replaced by the behavioural models in dv/macros.
MACRO_SIM_DIR ?= $(BUILD)/sim_macros
MACRO_MODELS := $(wildcard dv/macros/*.v)
MACRO_SIM_BIN := $(MACRO_SIM_DIR)/obj/Vant_tb_top
MACRO_SIM_FLAGS := $(subst $(SIM_DIR)/obj,$(MACRO_SIM_DIR)/obj,$(VERILATOR_SIM_FLAGS)) \
	+define+ANT_SYNTH_MACROS

.PHONY: sim-macros test-macros

sim-macros: $(MACRO_SIM_BIN)

$(MACRO_SIM_BIN): $(SIM_DEPS) $(MACRO_MODELS)
	@mkdir -p $(MACRO_SIM_DIR)
	verilator $(MACRO_SIM_FLAGS) -f $(ANT_F) $(MACRO_MODELS) $(SIM_SOURCES) \
		> $(MACRO_SIM_DIR)/build.log 2>&1 || (tail -40 $(MACRO_SIM_DIR)/build.log; exit 1)

test-macros: $(MACRO_SIM_BIN)
	bash dv/tests/run_tests.sh $(MACRO_SIM_BIN) $(MACRO_SIM_DIR)/logs dv/macros/tests.txt \
		/dev/null $(TEST_JOBS)
