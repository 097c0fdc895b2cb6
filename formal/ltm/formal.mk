# Proofs of the tone mapper input unit, run from the repository root with the shared task runner.

# name, sby file, sby task
LTM_FORMAL_TASKS := \
	ltm_in_geom:formal/ltm/ant_ltm_in.sby:geom \
	ltm_in_tout:formal/ltm/ant_ltm_in.sby:tout \
	ltm_in_live:formal/ltm/ant_ltm_in.sby:progress \
	ltm_in_cover:formal/ltm/ant_ltm_in.sby:cover

LTM_FORMAL_BUILD ?= build/formal
LTM_FORMAL_JOBS ?= 2
LTM_FORMAL_TASK_LIMIT ?= 2400

.PHONY: ltm-formal

ltm-formal: export TMPDIR := /tmp
ltm-formal:
	@mkdir -p $(LTM_FORMAL_BUILD)
	@rm -f $(foreach t,$(LTM_FORMAL_TASKS),$(LTM_FORMAL_BUILD)/$(firstword $(subst :, ,$(t))).result)
	@printf '%s\n' $(LTM_FORMAL_TASKS) | tr ':' ' ' \
	  | xargs -P $(LTM_FORMAL_JOBS) -L 1 sh -c 'formal/sby_task.sh "$$0" "$$1" "$$2" $(LTM_FORMAL_TASK_LIMIT)'; \
	  status=$$?; \
	  total=$$(printf '%s\n' $(LTM_FORMAL_TASKS) | wc -l); \
	  passed=$$(cat $(foreach t,$(LTM_FORMAL_TASKS),$(LTM_FORMAL_BUILD)/$(firstword $(subst :, ,$(t))).result) \
	    2>/dev/null | awk '$$3 == "PASS"' | wc -l); \
	  echo "formal: $$passed of $$total tasks passed"; \
	  if [ $$status -ne 0 ] || [ $$passed -ne $$total ]; then exit 1; fi
