# TONE MAPPER REGISTER HEADER
.PHONY: ltm-regs

ltm-regs:
	python3 scripts/check_ltm_regs.py
