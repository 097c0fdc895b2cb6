# SYNTHESIS AND TIMING
FLOW_HOME   ?= /opt/orfs/flow
SYNTH_DIR   := $(abspath $(BUILD)/synth)
SYNTH_UNITS := ing dpc mrg me tnr ref csr
SYNTH_FLOW   = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYNTH_DIR) ANT_ROOT=$(CURDIR)

# The merge maps with the area script because the speed script runs past an hour on it.
SYNTH_FLAGS_mrg := ABC_AREA=1

# One top per run: $(1) module, $(2) flow variant, $(3) extra flow settings.
define synth_run
	$(SYNTH_FLOW) DESIGN_NAME=$(1) FLOW_VARIANT=$(2) $(3) $(SYNTH_DIR)/results/asap7/ant_top/$(2)/1_2_yosys.v
	mkdir -p $(SYNTH_DIR)/sta_$(2)
	set -o pipefail; cd $(SYNTH_DIR)/sta_$(2) && SYNTH_RESULTS=$(SYNTH_DIR)/results/asap7/ant_top/$(2) \
	  STA_DESIGN=$(1) STA_LIBS="$$($(SYNTH_FLOW) -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	  sta -no_init -exit $(CURDIR)/syn/sta.tcl 2>&1 | grep -v '^Warning 1212' | tee sta.log
	grep "cells$$\|Chip area" $(SYNTH_DIR)/reports/asap7/ant_top/$(2)/synth_stat.txt
endef

.PHONY: synth synth-units

synth:
	$(call synth_run,ant_top,base,)

synth-units: $(addprefix synth-unit-,$(SYNTH_UNITS))

synth-unit-%:
	$(call synth_run,ant_$*,unit_$*,SYNTH_KEEP_MODULES= $(SYNTH_FLAGS_$*))

# A unit with its sub-modules kept, for cells per sub-module. Keeping them stops optimization
# across their ports, so the unit's total differs a little from synth-unit.
synth-tree-%:
	$(call synth_run,ant_$*,tree_$*,SYNTH_KEEP_MODULES= SYNTH_HIERARCHICAL=1 \
	  SYNTH_MINIMUM_KEEP_SIZE=0 $(SYNTH_FLAGS_$*))

# MEMORY TABLE
# Bits of the arrays that go to macros, from the RTL, against the macro bits of the netlists.
# The full netlist is preferred, and a unit netlist stands in for a unit it does not hold.
MEM_NETLISTS ?= $(wildcard $(SYNTH_DIR)/results/asap7/ant_top/*/1_2_yosys.v)

.PHONY: mem-table mem-table-rtl

mem-table:
	mkdir -p $(SYNTH_DIR)
	$(YOSYS) -q -l $(SYNTH_DIR)/arrays.log -p 'read_slang -f $(RTL_F) --top $(TOP) --keep-hierarchy' \
	  -p 'hierarchy -top $(TOP)' -p 'memory_collect' -p 'tee -q -o $(SYNTH_DIR)/arrays.il dump t:$$mem_v2'
	python3 syn/mem_table.py $(SYNTH_DIR)/arrays.il $(MEM_NETLISTS)

# The same table before synthesis, from the design elaborated with the macro models in place of
# the macros. Synthesis keeps every macro instance, so the counts agree with a netlist's.
mem-table-rtl:
	mkdir -p $(SYNTH_DIR)
	$(YOSYS) -q -l $(SYNTH_DIR)/arrays.log -p 'read_slang -f $(RTL_F) --top $(TOP) --keep-hierarchy' \
	  -p 'hierarchy -top $(TOP)' -p 'memory_collect' -p 'tee -q -o $(SYNTH_DIR)/arrays.il dump t:$$mem_v2'
	$(YOSYS) -q -l $(SYNTH_DIR)/macros_rtl.log \
	  -p 'read_slang -f $(RTL_F) $(MACRO_MODELS) -D ANT_SYNTH_MACROS --top $(TOP) --keep-hierarchy' \
	  -p 'hierarchy -top $(TOP)' -p 'write_verilog -noattr $(SYNTH_DIR)/macros_rtl.v'
	python3 syn/mem_table.py $(SYNTH_DIR)/arrays.il $(SYNTH_DIR)/macros_rtl.v
