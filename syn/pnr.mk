# LAYOUT
# Each block is laid out from a copy of the committed tree, so edits made while the flow runs
# do not reach it. PNR_BLOCKS names the modules without their ant_ prefix. A unit over about
# 50,000 cells does not fit the flow in 24 GB, so it is laid out as one of its repeated
# slices (ant_tnr_lane for ant_tnr).
PNR_DIR      := $(abspath $(BUILD)/pnr)
PNR_BLOCKS   ?= csr tnr_lane
PNR_CORES    ?= 4
PNR_FLOW      = nice $(MAKE) -C $(FLOW_HOME) WORK_HOME=$(PNR_DIR) NUM_CORES=$(PNR_CORES) SYNTH_KEEP_MODULES=

.PHONY: pnr

pnr: $(addprefix pnr-,$(PNR_BLOCKS))

pnr-%:
	rm -rf $(PNR_DIR)/src_$*
	mkdir -p $(PNR_DIR)/src_$*
	git archive HEAD | tar -x -C $(PNR_DIR)/src_$*
	$(PNR_FLOW) DESIGN_CONFIG=$(PNR_DIR)/src_$*/syn/config.mk DESIGN_NAME=ant_$* FLOW_VARIANT=pnr_$* \
	  POST_FINAL_REPORT_TCL=$(PNR_DIR)/src_$*/syn/pnr_final.tcl $(PNR_FLAGS_$*) \
	  $(PNR_DIR)/logs/asap7/ant_top/pnr_$*/6_report.log $(PNR_DIR)/results/asap7/ant_top/pnr_$*/6_final.v
	python3 scripts/pnr_report.py $(PNR_DIR) pnr_$*
