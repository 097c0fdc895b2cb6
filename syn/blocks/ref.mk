# REFERENCE ENGINE
# The band is placed as five copies of one ant_ref_band_group block and the refine selects as
# six copies of one ant_ref_rf_group block. The parent's power ring sits between core and die
# edge and needs about 1.7 um there, as in the DPC pixel path.
PNR_MACROS_ref = ref_band_group ref_rf_group
PNR_FLAGS_ref  = CORE_MARGIN=2 MACRO_PLACE_HALO="2 2" \
                 PRE_IO_PLACEMENT_TCL=$(PNR_DIR)/src_ref/syn/blocks/clock_pin.tcl
# BAND GROUP AND REFINE GROUP
# Routing stops at M5, the top layer of the block's own grid, so that the parent's M6 straps
# and signal routes can pass over every placed copy. The band group holds the 120 RAM macros
# of its ten slots, whose supply bars are on M4, so its grid script adds a macro grid that drops
# the M5 stripes onto them.
# Below M5 the macros block every layer, so only the gaps between them carry signals across.
# The macro placer packed the macros into a grid with 2 to 4 um gaps, and the placer's estimate
# put 44% of the routing tiles over capacity. The tiles are now placed by a script in units of
# the ten slots that one read select ORs, with their pin edges facing a channel
# (band_macro_place.tcl), and each unit's outputs have their pins on the edge beside it
# (band_pins.tcl). At 55% and a 15.9 um channel, still without the pin constraint, the global
# route overflowed 352 times, nearly all in the channels. The core is therefore larger and wider
# for a 22 um channel, and there the global route has no overflow.
# BAND_GAP_X is the gap between the backs of two units, BAND_GAP_Y the gap between tiles of a
# column, which the row halo keeps free of cells for horizontal routes, and BAND_MARGIN_X the
# gap at the left and right core edges.
# PORT LATENCY
# ANT_PORT_LATENCY is the largest clock insertion delay of the block's own tree at the slow
# corner, read from the CTS log of make pnr-clock-<block> with ANT_PORT_LATENCY unset. The band
# group's tree reaches 478.7 ps at its registers to 810.0 ps at its macros there (352.3 to
# 605.4 ps at the fast corner), the refine group's 124.6 to 171.9 ps (72.0 to 116.6 ps).
PNR_FLAGS_ref_band_group = ANT_PORT_LATENCY=810 MAX_ROUTING_LAYER=M5 \
                           CORE_UTILIZATION=47 CORE_ASPECT_RATIO=0.79 \
                           MACRO_PLACEMENT_TCL=$(PNR_DIR)/src_ref_band_group/syn/blocks/band_macro_place.tcl \
                           BAND_GAP_X=2 BAND_GAP_Y=3 BAND_MARGIN_X=2 \
                           PRE_IO_PLACEMENT_TCL=$(PNR_DIR)/src_ref_band_group/syn/blocks/band_pins.tcl \
                           PDN_TCL=$(PNR_DIR)/src_ref_band_group/syn/blocks/block_macro_pdn.tcl
PNR_FLAGS_ref_rf_group   = ANT_PORT_LATENCY=172 MAX_ROUTING_LAYER=M5 \
                           PDN_TCL=$(FLOW_HOME)/platforms/asap7/openRoad/pdn/BLOCK_grid_strategy.tcl
