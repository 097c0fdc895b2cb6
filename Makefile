SHELL      := /bin/bash
BUILD      ?= build
TOP        := ant_top
RTL_F      := rtl/ant.f
JOBS       ?= $(shell nproc)
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys

export TMPDIR := /tmp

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
-include dv/unit/unit.mk
-include formal/formal.mk
-include syn/synth.mk
-include dv/accuracy/accuracy.mk

clean:
	rm -rf $(BUILD)

# CONTINUOUS INTEGRATION
.PHONY: ci regs
ci:
	bash scripts/ci.sh

regs:
	python3 scripts/check_regs.py
