# UNIT TESTBENCHES
UNIT_DIR   ?= $(BUILD)/unit
UNIT_FLAGS := --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal \
	-Wno-lint -Wno-style -CFLAGS -O1 --output-split 20000 -j $(JOBS)
UNIT_SEEDS_ING ?= 1 2 3 4
UNIT_SEEDS_REF ?= 1 7
UNIT_SEEDS_ME ?= 1 2 3

UNIT_ING_BIN := $(UNIT_DIR)/ing/Vant_ing_tb
UNIT_ING_REDUCED_BIN := $(UNIT_DIR)/ing_reduced/Vant_ing_tb
UNIT_REF_BIN := $(UNIT_DIR)/ref/Vtb_ref
UNIT_ME_BIN := $(UNIT_DIR)/me/Vtb_me
UNIT_ME_SHORT_BIN := $(UNIT_DIR)/me_short/Vtb_me

$(UNIT_ING_BIN): $(wildcard rtl/ing/*.v rtl/include/*.vh dv/unit/ing/* dv/checkers/ant_ing_checker.sv)
	@mkdir -p $(UNIT_DIR)/ing
	verilator $(UNIT_FLAGS) --top-module ant_ing_tb -f dv/unit/ing/tb.f -Mdir $(UNIT_DIR)/ing \
		-o Vant_ing_tb > $(UNIT_DIR)/ing/build.log 2>&1 || (tail -30 $(UNIT_DIR)/ing/build.log; exit 1)

$(UNIT_ING_REDUCED_BIN): $(wildcard rtl/ing/*.v rtl/include/*.vh dv/unit/ing/* dv/checkers/ant_ing_checker.sv)
	@mkdir -p $(UNIT_DIR)/ing_reduced
	verilator $(UNIT_FLAGS) +define+ANT_REDUCED --top-module ant_ing_tb -f dv/unit/ing/tb.f \
		-Mdir $(UNIT_DIR)/ing_reduced -o Vant_ing_tb > $(UNIT_DIR)/ing_reduced/build.log 2>&1 \
		|| (tail -30 $(UNIT_DIR)/ing_reduced/build.log; exit 1)

$(UNIT_REF_BIN): $(wildcard rtl/ref/*.v rtl/include/*.vh dv/unit/ref/* dv/checkers/ant_ref_checker.sv)
	@mkdir -p $(UNIT_DIR)/ref
	verilator $(UNIT_FLAGS) --timescale 1ns/1ps --top-module tb_ref -f dv/unit/ref/tb.f \
		-Mdir $(UNIT_DIR)/ref -o Vtb_ref > $(UNIT_DIR)/ref/build.log 2>&1 \
		|| (tail -30 $(UNIT_DIR)/ref/build.log; exit 1)

# The search testbench's model loops must not be unrolled, or the generated code explodes.
$(UNIT_ME_BIN): $(wildcard rtl/me/*.v rtl/include/*.vh dv/unit/me/* dv/checkers/ant_me_checker.sv)
	@mkdir -p $(UNIT_DIR)/me
	verilator $(UNIT_FLAGS) --timescale 1ns/1ps --unroll-count 2 -fno-inline --top-module tb_me \
		-f dv/unit/me/tb.f -Mdir $(UNIT_DIR)/me -o Vtb_me > $(UNIT_DIR)/me/build.log 2>&1 \
		|| (tail -30 $(UNIT_DIR)/me/build.log; exit 1)

# Frames of one tile row, whose fill can still run after the row's search
$(UNIT_ME_SHORT_BIN): $(wildcard rtl/me/*.v rtl/include/*.vh dv/unit/me/* dv/checkers/ant_me_checker.sv)
	@mkdir -p $(UNIT_DIR)/me_short
	verilator $(UNIT_FLAGS) --timescale 1ns/1ps --unroll-count 2 -fno-inline +define+TB_ME_HEIGHT=16 \
		--top-module tb_me -f dv/unit/me/tb.f -Mdir $(UNIT_DIR)/me_short -o Vtb_me \
		> $(UNIT_DIR)/me_short/build.log 2>&1 || (tail -30 $(UNIT_DIR)/me_short/build.log; exit 1)

.PHONY: unit unit-ing unit-ing-reduced unit-ref unit-me unit-me-short
unit: unit-ing unit-ref unit-me unit-me-short

unit-me: $(UNIT_ME_BIN)
	bash dv/unit/run_unit.sh me $(UNIT_ME_BIN) $(UNIT_DIR)/me "$(UNIT_SEEDS_ME)"

unit-me-short: $(UNIT_ME_SHORT_BIN)
	bash dv/unit/run_unit.sh me_short $(UNIT_ME_SHORT_BIN) $(UNIT_DIR)/me_short "$(UNIT_SEEDS_ME)"

unit-ing: $(UNIT_ING_BIN)
	bash dv/unit/run_unit.sh ing $(UNIT_ING_BIN) $(UNIT_DIR)/ing "$(UNIT_SEEDS_ING)"

unit-ing-reduced: $(UNIT_ING_REDUCED_BIN)
	bash dv/unit/run_unit.sh ing_reduced $(UNIT_ING_REDUCED_BIN) $(UNIT_DIR)/ing_reduced \
		"$(UNIT_SEEDS_ING)"

unit-ref: $(UNIT_REF_BIN)
	bash dv/unit/run_unit.sh ref $(UNIT_REF_BIN) $(UNIT_DIR)/ref "$(UNIT_SEEDS_REF)"
