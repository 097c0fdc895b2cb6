# LAYOUT
# Each block is laid out from a copy of the committed tree, so edits made while the flow runs
# do not reach it. PNR_BLOCKS names the modules without their ant_ prefix. A unit over about
# 50,000 cells does not fit the flow in 24 GB, so it is laid out at a reduced size (ant_ing,
# see syn/blocks/ing.mk), as one of its repeated slices or sub-modules, or in levels with its
# sub-modules placed as macros. The list is meant to put every RTL module inside at least one
# layout, and the README has the table from module to layout.
PNR_DIR      := $(abspath $(BUILD)/pnr)
PNR_BLOCKS   ?= csr ing ing_port tnr_lane mrg_expo mrg_setup ref_mc ref_wr dpc_map dpc_lane \
                block-dpc_rank block-me_coarse_group block-me_refine_group \
                block-ref_band_group block-ref_rf_group \
                reset_sync dpc_mode mrg_noise me_pick9 me_bin tnr_window tnr_tables tnr_mc tnr_out \
                ref_fill dpc_pix me ref
PNR_CORES    ?= 4
PNR_FLOW      = nice $(MAKE) -C $(FLOW_HOME) WORK_HOME=$(PNR_DIR) NUM_CORES=$(PNR_CORES) SYNTH_KEEP_MODULES=
PNR_RESULTS   = $(PNR_DIR)/results/asap7/ant_top
PNR_LOGS      = $(PNR_DIR)/logs/asap7/ant_top

# PER-BLOCK SETTINGS
# PNR_FLAGS_<name> holds extra flow variables, PNR_MACROS_<name> the sub-modules that are
# laid out on their own and placed as macros.
include $(wildcard syn/blocks/*.mk)
PNR_PARENTS  := $(patsubst PNR_MACROS_%,%,$(filter PNR_MACROS_%,$(.VARIABLES)))
PNR_MODULES  := $(sort $(foreach p,$(PNR_PARENTS),$(PNR_MACROS_$(p))))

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

# The final report of a finished flat layout again, with the committed report script. The
# layout itself is not touched.
pnr-report-%:
	cp syn/pnr_final.tcl $(PNR_DIR)/src_$*/syn/pnr_final.tcl
	$(PNR_FLOW) DESIGN_CONFIG=$(PNR_DIR)/src_$*/syn/config.mk DESIGN_NAME=ant_$* FLOW_VARIANT=pnr_$* \
	  POST_FINAL_REPORT_TCL=$(PNR_DIR)/src_$*/syn/pnr_final.tcl $(PNR_FLAGS_$*) do-6_report
	python3 scripts/pnr_report.py $(PNR_DIR) pnr_$*

# CLOCK INSERTION DELAY
# A block's flow up to clock tree synthesis without its timing repair, which the missing port
# latency can stop, in a variant of its own. The CTS log ends with the tree's insertion delay at
# each corner.
pnr-clock-%:
	rm -rf $(PNR_DIR)/src_$*
	mkdir -p $(PNR_DIR)/src_$*
	git archive HEAD | tar -x -C $(PNR_DIR)/src_$*
	$(PNR_FLOW) DESIGN_CONFIG=$(PNR_DIR)/src_$*/syn/config.mk DESIGN_NAME=ant_$* FLOW_VARIANT=clock_$* \
	  $(PNR_FLAGS_$*) SKIP_CTS_REPAIR_TIMING=1 $(PNR_RESULTS)/clock_$*/4_1_cts.odb
	grep -A10 "^clock insertion delay" $(PNR_LOGS)/clock_$*/4_1_cts.log

# HIERARCHICAL LAYOUT
# A block is laid out like any other module, and its abstract (LEF and one timing model per
# corner) is written only after its report passes. Its LEF stands for the abstract, so a block
# is not laid out again for the next parent. Remove its result folder after an RTL change.
# Each corner's model comes from a session that loads that corner alone. With both loaded,
# write_timing_model -scene BC kept the slow clock-to-output delays (274 ps for 132 ps in
# ant_dpc_rank), which made hold into the parent look better than it is.
define PNR_MODULE_RULE
$(PNR_RESULTS)/pnr_$(1)/ant_$(1).lef:
	rm -rf $(PNR_DIR)/src_$(1)
	mkdir -p $(PNR_DIR)/src_$(1)
	git archive HEAD | tar -x -C $(PNR_DIR)/src_$(1)
	$$(PNR_FLOW) DESIGN_CONFIG=$(PNR_DIR)/src_$(1)/syn/config.mk DESIGN_NAME=ant_$(1) \
	  FLOW_VARIANT=pnr_$(1) POST_FINAL_REPORT_TCL=$(PNR_DIR)/src_$(1)/syn/pnr_final.tcl \
	  $$(PNR_FLAGS_$(1)) $(PNR_LOGS)/pnr_$(1)/6_report.log $(PNR_RESULTS)/pnr_$(1)/6_final.v
	python3 scripts/pnr_report.py $(PNR_DIR) pnr_$(1)
	$$(PNR_FLOW) DESIGN_CONFIG=$(PNR_DIR)/src_$(1)/syn/config.mk DESIGN_NAME=ant_$(1) \
	  FLOW_VARIANT=pnr_$(1) POST_FINAL_REPORT_TCL=$(PNR_DIR)/src_$(1)/syn/pnr_final.tcl \
	  $$(PNR_FLAGS_$(1)) CORNERS=BC generate_abstract
	$$(PNR_FLOW) DESIGN_CONFIG=$(PNR_DIR)/src_$(1)/syn/config.mk DESIGN_NAME=ant_$(1) \
	  FLOW_VARIANT=pnr_$(1) POST_FINAL_REPORT_TCL=$(PNR_DIR)/src_$(1)/syn/pnr_final.tcl \
	  $$(PNR_FLAGS_$(1)) CORNERS=WC do-generate_abstract

.PHONY: pnr-block-$(1)
pnr-block-$(1): $(PNR_RESULTS)/pnr_$(1)/ant_$(1).lef
endef

define PNR_PARENT_RULE
pnr-$(1): $(foreach b,$(PNR_MACROS_$(1)),$(PNR_RESULTS)/pnr_$(b)/ant_$(b).lef)
	rm -rf $(PNR_DIR)/src_$(1)
	mkdir -p $(PNR_DIR)/src_$(1)
	git archive HEAD | tar -x -C $(PNR_DIR)/src_$(1)
	$$(PNR_FLOW) DESIGN_CONFIG=$(PNR_DIR)/src_$(1)/syn/hier.mk DESIGN_NAME=ant_$(1) \
	  FLOW_VARIANT=pnr_$(1) POST_FINAL_REPORT_TCL=$(PNR_DIR)/src_$(1)/syn/hier_final.tcl \
	  ANT_BLOCKS="$(PNR_MACROS_$(1))" $$(PNR_FLAGS_$(1)) \
	  $(PNR_LOGS)/pnr_$(1)/6_report.log $(PNR_RESULTS)/pnr_$(1)/6_final.v
	python3 scripts/pnr_report.py $(PNR_DIR) pnr_$(1) --blocks
endef

$(foreach m,$(PNR_MODULES),$(eval $(call PNR_MODULE_RULE,$(m))))
$(foreach p,$(PNR_PARENTS),$(eval $(call PNR_PARENT_RULE,$(p))))
