# FULL-FRAME RUN
# Three 3840 x 2160 frames through the whole block, outside the test list. The binary is copied
# first, so a rebuild of build/sim while the run goes on does not replace it.
FULL_FRAME_DIR ?= $(SIM_DIR)/full_frame
FULL_FRAME_SEED ?= 1
FULL_FRAME_LOG := $(FULL_FRAME_DIR)/me_full_frame_$(FULL_FRAME_SEED).log

.PHONY: full-frame

full-frame: $(SIM_BIN)
	@mkdir -p $(FULL_FRAME_DIR)
	cp $(SIM_BIN) $(FULL_FRAME_DIR)/Vant_tb_top
	@start=$$(date +%s); \
	$(FULL_FRAME_DIR)/Vant_tb_top +TEST=me_full_frame +SEED=$(FULL_FRAME_SEED) \
	  +verilator+seed+$(FULL_FRAME_SEED) +verilator+rand+reset+2 > $(FULL_FRAME_LOG) 2>&1; \
	status=$$?; \
	echo "full-frame: exit status $$status, wall time $$(( $$(date +%s) - start )) s" | tee -a $(FULL_FRAME_LOG); \
	grep -E "^TEST (PASSED|FAILED)" $(FULL_FRAME_LOG); \
	[ $$status -eq 0 ] && grep -q "^TEST PASSED" $(FULL_FRAME_LOG) && \
	  ! grep -qE "%Error|Assertion failed" $(FULL_FRAME_LOG)
