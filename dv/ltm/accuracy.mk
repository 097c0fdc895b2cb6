# LOCAL TONE MAPPER ACCURACY
# The model alone on generated scenes, held to float64, then the same scenes through the RTL.
LTM_ACC_DIR ?= $(BUILD)/ltm_accuracy
LTM_ACC_PYTHON ?= python3
LTM_ACC_SEED ?= 7
LTM_ACC_HARNESS := $(LTM_ACC_DIR)/obj/Vant_ltm_harness
LTM_ACC_DEPS := dv/ltm/accuracy/ant_ltm_harness.sv \
	$(wildcard dv/ltm/model/*.sv dv/ltm/model/*.svh rtl/include/ant_ltm_*.vh)

# The model's own lint warnings do not stop the harness build.
LTM_ACC_FLAGS := --binary -j 2 -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -MAKEFLAGS OPT_FAST=-O1 \
	-Irtl/include -Idv/ltm/model --top-module ant_ltm_harness \
	-Mdir $(LTM_ACC_DIR)/obj -o Vant_ltm_harness

.PHONY: ltm-accuracy ltm-accuracy-model

$(LTM_ACC_HARNESS): $(LTM_ACC_DEPS)
	@mkdir -p $(LTM_ACC_DIR)
	verilator $(LTM_ACC_FLAGS) dv/ltm/model/ant_ltm_model_pkg.sv dv/ltm/accuracy/ant_ltm_harness.sv \
		> $(LTM_ACC_DIR)/build.log 2>&1 || (tail -40 $(LTM_ACC_DIR)/build.log; exit 1)

# Float64 checks of the model only, without the RTL runs
ltm-accuracy-model: $(LTM_ACC_HARNESS)
	$(LTM_ACC_PYTHON) dv/ltm/accuracy/ltm_accuracy.py --harness $(LTM_ACC_HARNESS) \
		--work $(LTM_ACC_DIR)/scenes --seed $(LTM_ACC_SEED)

ltm-accuracy: $(LTM_ACC_HARNESS) $(LTM_SIM_BIN)
	$(LTM_ACC_PYTHON) dv/ltm/accuracy/ltm_accuracy.py --harness $(LTM_ACC_HARNESS) \
		--work $(LTM_ACC_DIR)/scenes --seed $(LTM_ACC_SEED) --sim $(LTM_SIM_BIN)
