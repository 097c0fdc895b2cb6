# Formal proofs with SymbiYosys, run from the repository root.

FORMAL_BUILD ?= build/formal
FORMAL_JOBS ?= $(shell echo $$(( ($(JOBS) + 1) / 2 )))
FORMAL_TASK_LIMIT ?= 2400

# name, sby file, sby task, longest first, because the tasks start in this order
FORMAL_TASKS := \
	ref_valid:formal/ref/ant_ref_valid.sby:valid \
	ing_tout:formal/ing/ant_ing.sby:tout \
	ref_valid_abort:formal/ref/ant_ref_valid.sby:valid_abort \
	ref_stop:formal/ref/ant_ref_fill.sby:stop \
	ref_valid_cover:formal/ref/ant_ref_valid.sby:valid_cover \
	ing_cover:formal/ing/ant_ing.sby:cover \
	ing_slots:formal/ing/ant_ing.sby:slots \
	ing_data:formal/ing/ant_ing.sby:data \
	ing_geom_wide:formal/ing/ant_ing.sby:geom_wide \
	ing_geom:formal/ing/ant_ing.sby:geom \
	tnr_cap:formal/tnr/ant_tnr_cap.sby:cap \
	tnr_cap_cover:formal/tnr/ant_tnr_cap.sby:cap_cover \
	ref_cover:formal/ref/ant_ref_fill.sby:cover \
	ref_giveup:formal/ref/ant_ref_fill.sby:giveup \
	ref_count:formal/ref/ant_ref_fill.sby:count \
	ref_wdog:formal/ref/ant_ref_wr.sby:wdog

.PHONY: formal

formal: export TMPDIR := /tmp
formal:
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(FORMAL_BUILD)/*.result
	@printf '%s\n' $(FORMAL_TASKS) | tr ':' ' ' \
	  | xargs -P $(FORMAL_JOBS) -L 1 sh -c 'formal/sby_task.sh "$$0" "$$1" "$$2" $(FORMAL_TASK_LIMIT)'; \
	  status=$$?; \
	  total=$$(printf '%s\n' $(FORMAL_TASKS) | wc -l); \
	  passed=$$(cat $(FORMAL_BUILD)/*.result 2>/dev/null | awk '$$3 == "PASS"' | wc -l); \
	  echo "formal: $$passed of $$total tasks passed"; \
	  if [ $$status -ne 0 ] || [ $$passed -ne $$total ]; then exit 1; fi
