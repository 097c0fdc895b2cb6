# MERGE ACCURACY AND DENOISER SCENES
ACC_DIR ?= build/accuracy
ACC_PYTHON ?= python3
ACC_HARNESS := $(ACC_DIR)/obj/Vant_merge_harness
ACC_DEPS := dv/accuracy/ant_merge_harness.sv $(wildcard dv/model/*.sv dv/model/*.svh rtl/include/*.vh)

# The model's own lint warnings are not ours to fix here, so they do not stop the build.
ACC_VERILATOR_FLAGS := --binary -j 2 -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique \
	-Irtl/include -Idv/model --top-module ant_merge_harness \
	-Mdir $(ACC_DIR)/obj -o Vant_merge_harness

.PHONY: accuracy psnr-scenes

$(ACC_HARNESS): $(ACC_DEPS)
	@mkdir -p $(ACC_DIR)
	verilator $(ACC_VERILATOR_FLAGS) dv/model/ant_model_pkg.sv dv/accuracy/ant_merge_harness.sv \
		> $(ACC_DIR)/build.log 2>&1 || (tail -40 $(ACC_DIR)/build.log; exit 1)

accuracy: $(ACC_HARNESS)
	$(ACC_PYTHON) dv/accuracy/merge_accuracy.py --harness $(ACC_HARNESS) --work $(ACC_DIR)/merge

psnr-scenes:
	$(ACC_PYTHON) dv/accuracy/make_scene.py $(ACC_DIR)/scenes
