# TONE MAPPER SYNTHESIS AND TIMING
# The same flow and timing script as Anteater-ISP, from the tone mapper's own config and SDC.
LTM_SYNTH_DIR := $(abspath $(BUILD)/ltm_synth)
LTM_SYNTH_FLOW = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/ltm/config.mk \
	WORK_HOME=$(LTM_SYNTH_DIR) ANT_ROOT=$(CURDIR)

.PHONY: ltm-synth

ltm-synth:
	$(LTM_SYNTH_FLOW) $(LTM_SYNTH_DIR)/results/asap7/ant_ltm_top/base/1_2_yosys.v
	mkdir -p $(LTM_SYNTH_DIR)/sta
	set -o pipefail; cd $(LTM_SYNTH_DIR)/sta && \
	  SYNTH_RESULTS=$(LTM_SYNTH_DIR)/results/asap7/ant_ltm_top/base STA_DESIGN=ant_ltm_top \
	  STA_UNITS="in guide splat grid slice map csr" \
	  STA_LIBS="$$($(LTM_SYNTH_FLOW) -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	  sta -no_init -exit $(CURDIR)/syn/sta.tcl 2>&1 | grep -v '^Warning 1212' | tee sta.log
	grep "cells$$\|Chip area" $(LTM_SYNTH_DIR)/reports/asap7/ant_ltm_top/base/synth_stat.txt
