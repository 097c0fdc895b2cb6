# GATE-LEVEL SIMULATION
# The synthesized netlist of one unit, taken from its layout run, replaces the unit's RTL in
# the top-level testbench, which runs the tests of GLS_TEST in Verilator. Icarus then resets
# the design from an unknown state and checks the control outputs. GLS_NETLIST can name the
# routed netlist instead. GLS_FULL names a netlist of the whole design, which then replaces every
# RTL file in both runs.
GLS_UNIT ?= csr
GLS_NETLIST ?= $(BUILD)/pnr/results/asap7/ant_top/pnr_$(GLS_UNIT)/1_2_yosys.v
GLS_TEST ?= clean_recursion
GLS_SEED ?= 1
GLS_FULL ?=
GLS_GATES = $(if $(GLS_FULL),$(GLS_FULL),$(GLS_NETLIST))

# Each unit and the whole design build in their own folder, so a run never picks up the file
# list or the model of another.
GLS_DIR ?= $(BUILD)/gls/$(if $(GLS_FULL),full,$(GLS_UNIT))
GLS_CELLS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
# Verilator takes the flops from dv/gls, because it runs the library's flop UDPs out of order.
GLS_VL_CELLS := $(filter-out %_SEQ_RVT_TT_220101.v,$(GLS_CELLS)) dv/gls/ant_gls_seq_cells.v
GLS_SIM_BIN := $(GLS_DIR)/obj/Vant_tb_top

# A unit of gates runs many times slower than its RTL, so one test gets an hour.
GLS_TIMEOUT ?= 3600

# CHECKERS
# A checker that reads internal nets of the netlist cannot bind, because synthesis flattens the
# unit and renames those nets. The unit's own checker goes, and so does the invariant checker
# for the reference engine and the denoiser, which it reads inside. The whole netlist also
# splits the buses between the units into single bits, so the cover checker goes with it.
GLS_UNIT_DROP = dv/checkers/ant_$(GLS_UNIT)_checker.sv \
	$(if $(filter ref tnr,$(GLS_UNIT)),dv/checkers/ant_invariant_checker.sv)
GLS_FULL_DROP = $(UNIT_CHECKERS) dv/checkers/ant_invariant_checker.sv \
	dv/checkers/ant_cover_checker.sv
GLS_SOURCES = $(filter-out $(if $(GLS_FULL),$(GLS_FULL_DROP),$(GLS_UNIT_DROP)),$(SIM_SOURCES))
GLS_RTL_DROP = $(if $(GLS_FULL),rtl/,rtl/$(GLS_UNIT)/)
# The unit netlist is flattened, so a module of the unit that another unit also instantiates
# keeps its RTL file.
GLS_RTL_KEEP_ref = rtl/ref/ant_ref_compand.v
GLS_RTL_KEEP_mrg = rtl/mrg/ant_mrg_recip.v
GLS_RTL_KEEP = $(if $(GLS_FULL),,$(GLS_RTL_KEEP_$(GLS_UNIT)))
GLS_SIM_FLAGS := $(subst $(SIM_DIR)/obj,$(GLS_DIR)/obj,$(VERILATOR_SIM_FLAGS)) \
	+define+ANT_SYNTH_MACROS -Wno-SPECIFYIGN

.PHONY: gls gls-test gls-reset gls-cells

gls: gls-cells gls-test gls-reset

# The flop models of the Verilator run, in a shift chain against RTL.
gls-cells:
	@mkdir -p $(GLS_DIR)
	verilator --binary --timing --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN \
		--top-module ant_gls_cells_tb -Mdir $(GLS_DIR)/cells -o Vcells $(GLS_VL_CELLS) \
		dv/gls/ant_gls_cells_tb.v > $(GLS_DIR)/cells_build.log 2>&1 || (tail -20 $(GLS_DIR)/cells_build.log; exit 1)
	$(GLS_DIR)/cells/Vcells | tee $(GLS_DIR)/cells.log
	grep -q "^CELLS PASSED" $(GLS_DIR)/cells.log

# No line is left for the whole netlist, and grep then exits with 1.
$(GLS_DIR)/rtl.f: $(ANT_F)
	@mkdir -p $(GLS_DIR)
	grep -v "^+incdir\|^$(GLS_RTL_DROP)" $(ANT_F) > $@ || true
	for file in $(GLS_RTL_KEEP); do echo $$file; done >> $@

$(GLS_SIM_BIN): $(SIM_DEPS) $(MACRO_MODELS) $(GLS_GATES) $(GLS_DIR)/rtl.f dv/gls/ant_gls_seq_cells.v
	verilator $(GLS_SIM_FLAGS) -f $(GLS_DIR)/rtl.f $(GLS_GATES) $(GLS_VL_CELLS) $(MACRO_MODELS) \
		$(GLS_SOURCES) > $(GLS_DIR)/build.log 2>&1 || (tail -40 $(GLS_DIR)/build.log; exit 1)

gls-test: $(GLS_SIM_BIN)
	for name in $(GLS_TEST); do echo "$$name $(GLS_SEED)"; done > $(GLS_DIR)/tests.txt
	TEST_TIMEOUT=$(GLS_TIMEOUT) bash dv/tests/run_tests.sh $(GLS_SIM_BIN) $(GLS_DIR)/logs $(GLS_DIR)/tests.txt /dev/null 1

gls-reset: $(GLS_DIR)/rtl.f
	iverilog -g2005 -o $(GLS_DIR)/reset.vvp -I $(RTL_INC) -s ant_gls_reset_tb \
		-c $(GLS_DIR)/rtl.f $(GLS_GATES) $(GLS_CELLS) $(MACRO_MODELS) \
		dv/gls/ant_gls_reset_tb.v > $(GLS_DIR)/reset_build.log 2>&1 || (tail -20 $(GLS_DIR)/reset_build.log; exit 1)
	vvp -n $(GLS_DIR)/reset.vvp | tee $(GLS_DIR)/reset.log
	grep -q "^RESET PASSED" $(GLS_DIR)/reset.log
