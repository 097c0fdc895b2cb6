SHELL      := /bin/bash
BUILD      ?= build
TOP        := ant_top
RTL_F      := rtl/ant.f
JOBS       ?= $(shell nproc)
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys

export TMPDIR := /tmp
export OBJCACHE := $(shell command -v ccache 2> /dev/null)

.PHONY: all lint lint-verilator lint-slang elab clean

all: lint elab test

# LINT
lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -f $(RTL_F)

lint-slang:
	$(SLANG) --top $(TOP) -f $(RTL_F) -Wextra --error-limit 0

# ELABORATION CHECK
elab:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	@echo "elab: no latch, loop, undriven or multiply driven net"

# SIMULATION
-include dv/sim.mk
-include dv/coverage.mk
-include dv/unit/unit.mk
-include formal/formal.mk
-include syn/synth.mk
-include dv/accuracy/accuracy.mk
-include dv/full_frame.mk
-include dv/macros/macros.mk
-include dv/gls/gls.mk
-include syn/pnr.mk
-include dv/ltm/ltm.mk

clean:
	rm -rf $(BUILD)

# CONTINUOUS INTEGRATION
.PHONY: ci regs
ci:
	bash scripts/ci.sh

regs:
	python3 scripts/check_regs.py

# MUTANTS
# A mutant run builds its own copy of the tree and runs the one test named in its row.
MUTANT_SIM := $(BUILD)/sim/obj/Vant_tb_top
.PHONY: mutant-test mutant-lookup mutants
mutant-test: $(MUTANT_SIM)
	$(MUTANT_SIM) +TEST=$(T) +SEED=$(S) +verilator+seed+$(S) +verilator+rand+reset+2 > $(BUILD)/mutant_$(T).log 2>&1; \
	grep -q "^TEST PASSED" $(BUILD)/mutant_$(T).log && ! grep -qE "%Error|Assertion failed" $(BUILD)/mutant_$(T).log

# Before any mutant runs, the unmutated build looks up every test named in T without running it.
mutant-lookup: $(SIM_BIN)
	@status=0; for name in $(T); do \
	  $(SIM_BIN) +TEST=$$name +TEST_LOOKUP | grep -x "TEST FOUND $$name" || \
	    { echo "TEST MISSING $$name"; status=1; }; \
	done; exit $$status

# Each mutant builds with MUTANT_SIM_JOBS compiler jobs, and most of its objects come from the
# compiler cache.
MUTANT_JOBS ?= $(shell echo $$(( ($(JOBS) + 1) / 2 )))
MUTANT_SIM_JOBS ?= 1

mutants:
	SIM_JOBS=$(MUTANT_SIM_JOBS) python3 scripts/mutants.py run --jobs $(MUTANT_JOBS)
