# INGRESS AT REDUCED SIZE
# The full-size unit is past what one run holds, so it is laid out with ANT_REDUCED: a 30-slot
# pool at a stagger of 6 lines, which halves the aligner's selects and the pool's macros.
# Detailed placement may move a cell up to 2,000 sites and 400 rows: the first run stopped
# there with 14 buffers of the placement's timing repair, which sat over the macro field farther
# than the default 500 sites and 100 rows from any free row. The core is also held at 30%
# utilization instead of 40%, so that the rows between the 180 macros have room for those buffers.
PNR_FLAGS_ing = VERILOG_DEFINES="-D ANT_SYNTH_MACROS -D ANT_REDUCED" CORE_UTILIZATION=30 \
                DETAIL_PLACEMENT_ARGS="-max_displacement {2000 400}"
