# GATE-LEVEL SIMULATION
# The synthesized netlist of one unit, taken from its layout run, replaces the unit's RTL in
# the top-level testbench, which runs one test in Verilator. Icarus then resets the design
# from an unknown state and checks the control outputs. GLS_NETLIST can name the routed
# netlist instead, and GLS_FULL a netlist of the whole design for the reset check.
GLS_DIR ?= $(BUILD)/gls
GLS_UNIT ?= csr
GLS_NETLIST ?= $(BUILD)/pnr/results/asap7/ant_top/pnr_$(GLS_UNIT)/1_2_yosys.v
GLS_TEST ?= clean_recursion
GLS_SEED ?= 1
GLS_FULL ?=
GLS_CELLS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GLS_SIM_BIN := $(GLS_DIR)/obj/Vant_tb_top
# The unit's own checker reads its internal nets, which the netlist no longer has.
GLS_SOURCES = $(filter-out dv/checkers/ant_$(GLS_UNIT)_checker.sv,$(SIM_SOURCES))
GLS_SIM_FLAGS := $(subst $(SIM_DIR)/obj,$(GLS_DIR)/obj,$(VERILATOR_SIM_FLAGS)) \
	+define+ANT_SYNTH_MACROS -Wno-SPECIFYIGN

.PHONY: gls gls-test gls-reset

gls: gls-test gls-reset

$(GLS_DIR)/rtl.f: $(ANT_F)
	@mkdir -p $(GLS_DIR)
	grep -v "^+incdir\|^rtl/$(GLS_UNIT)/" $(ANT_F) > $@

$(GLS_SIM_BIN): $(SIM_DEPS) $(MACRO_MODELS) $(GLS_NETLIST) $(GLS_DIR)/rtl.f
	verilator $(GLS_SIM_FLAGS) -f $(GLS_DIR)/rtl.f $(GLS_NETLIST) $(GLS_CELLS) $(MACRO_MODELS) \
		$(GLS_SOURCES) > $(GLS_DIR)/build.log 2>&1 || (tail -40 $(GLS_DIR)/build.log; exit 1)

gls-test: $(GLS_SIM_BIN)
	echo "$(GLS_TEST) $(GLS_SEED)" > $(GLS_DIR)/tests.txt
	bash dv/tests/run_tests.sh $(GLS_SIM_BIN) $(GLS_DIR)/logs $(GLS_DIR)/tests.txt /dev/null 1

gls-reset: $(GLS_DIR)/rtl.f
	iverilog -g2005 -o $(GLS_DIR)/reset.vvp -I $(RTL_INC) -s ant_gls_reset_tb \
		$(if $(GLS_FULL),$(GLS_FULL),-c $(GLS_DIR)/rtl.f $(GLS_NETLIST)) $(GLS_CELLS) $(MACRO_MODELS) \
		dv/gls/ant_gls_reset_tb.v > $(GLS_DIR)/reset_build.log 2>&1 || (tail -20 $(GLS_DIR)/reset_build.log; exit 1)
	vvp -n $(GLS_DIR)/reset.vvp | tee $(GLS_DIR)/reset.log
	grep -q "^RESET PASSED" $(GLS_DIR)/reset.log
