# LOCAL TONE MAPPER
# The second block builds and tests from its own file list and top.
LTM_TOP := ant_ltm_top
LTM_F   := rtl/ltm.f

.PHONY: ltm-lint ltm-lint-verilator ltm-lint-slang ltm-elab

ltm-lint: ltm-lint-verilator ltm-lint-slang

ltm-lint-verilator:
	$(VERILATOR) --lint-only -Wall --top-module $(LTM_TOP) -f $(LTM_F)

ltm-lint-slang:
	$(SLANG) --top $(LTM_TOP) -f $(LTM_F) -Wextra --error-limit 0

ltm-elab:
	mkdir -p $(BUILD)/ltm_elab
	$(YOSYS) -q -l $(BUILD)/ltm_elab/yosys.log -s syn/ltm/elab.ys
	@echo "ltm-elab: no latch, loop, undriven or multiply driven net"

# UNIT TESTBENCHES
# The input unit and the grid builder have testbenches of their own.
.PHONY: ltm-unit
ltm-unit:
	status=0; \
	$(MAKE) --no-print-directory ltm-unit-in || status=1; \
	$(MAKE) --no-print-directory ltm-unit-grid || status=1; \
	exit $$status

-include dv/ltm/regs.mk
-include dv/ltm/sim.mk
-include dv/ltm/coverage.mk
-include dv/ltm/mutants.mk
-include $(wildcard dv/ltm/unit/*/unit.mk)
-include dv/ltm/accuracy.mk
-include formal/ltm/formal.mk
-include formal/ltm/map.mk
-include syn/ltm/synth.mk
