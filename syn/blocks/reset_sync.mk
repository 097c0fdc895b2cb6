# RESET SYNCHRONIZER
# Five cells at the default 40% give a core of 5 rows of 28 sites, in which detailed placement
# could not legalize the two flops beside the tap cells, so the core is made larger.
PNR_FLAGS_reset_sync = CORE_UTILIZATION=5
