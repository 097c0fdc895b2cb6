# Output FIFO credit bound of the tone mapper's map unit
LTM_FORMAL_TASKS_MAP := \
	ltm_map_credit:formal/ltm/ant_ltm_map_fifo.sby:credit \
	ltm_map_credit_cover:formal/ltm/ant_ltm_map_fifo.sby:credit_cover

LTM_FORMAL_TASKS += $(LTM_FORMAL_TASKS_MAP)
