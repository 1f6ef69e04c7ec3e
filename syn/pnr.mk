# Layout of each unit

PNR_DIR   ?= $(BUILD_DIR)/pnr
PNR_UNITS ?= $(MBO_UNITS)
PNR_CORES ?= 4
PNR_MAX_CELLS ?= 40000

include $(ROOT)/syn/units.mk

# Run one target of the flow for a unit
# Clear the make flags so that variables given to this make do not leak into
# the flow. Set TMPDIR and TERM, because Yosys's abc can hang with a long
# TMPDIR or an unset TERM.
pnr_flow = env -u MAKEFLAGS -u MAKEOVERRIDES -u MFLAGS TMPDIR=/tmp TERM=dumb \
	MBO_BUILD=$(call mbo_unit_build,$(1)) MBO_UNIT=$(1) MBO_UNIT_PARAMS='$(call mbo_unit_pnr_params,$(1))' \
	make --no-print-directory -C $(PNR_DIR)/$(1) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(ROOT)/syn/config.mk WORK_HOME=$(PNR_DIR)/$(1) NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-report $(addprefix pnr-,$(MBO_UNITS)) $(addprefix pnr-synth-,$(MBO_UNITS))

pnr: $(addprefix pnr-,$(PNR_UNITS))
	@$(MAKE) --no-print-directory pnr-report

pnr-report:
	@python3 $(ROOT)/syn/pnr_report.py $(PNR_DIR) $(PNR_UNITS)

# Cells of a synthesized unit, from the flow's statistics
pnr_cells = awk '/ cells$$/ { print $$1; exit }' $(PNR_DIR)/$(1)/reports/asap7/$(mbo_unit_$(1)_module)/base/synth_stat.txt

# Lay out one unit, then check the routed result
# A rerun goes on from the last finished step of the flow and keeps the log of
# the run before it.
# Stop after synthesis where the unit is too large for one layout run, which
# then needs a reduced size in the unit list. A failed run does not stop the
# other units. It leaves no check log, so the report fails on its missing
# figures.
$(addprefix pnr-,$(MBO_UNITS)): pnr-%:
	@mkdir -p $(PNR_DIR)/$*
	@rm -f $(PNR_DIR)/$*/check.log
	@if [ -f $(PNR_DIR)/$*/flow.log ]; then mv -f $(PNR_DIR)/$*/flow.log $(PNR_DIR)/$*/flow.previous.log; fi
	@echo "pnr: $* ($(mbo_unit_$*_module) $(call mbo_unit_pnr_params,$*)) on $(PNR_CORES) cores, log in $(PNR_DIR)/$*/flow.log"
	@if ! $(call pnr_flow,$*) synth > $(PNR_DIR)/$*/flow.log 2>&1; then \
		tail -n 20 $(PNR_DIR)/$*/flow.log; echo "pnr: $* synthesis failed"; \
	elif cells=$$($(call pnr_cells,$*)); [ -z "$$cells" ] || [ "$$cells" -gt $(PNR_MAX_CELLS) ]; then \
		echo "pnr: $* has $${cells:-an unknown number of} cells, over $(PNR_MAX_CELLS), set a reduced size"; \
	elif ! $(call pnr_flow,$*) finish >> $(PNR_DIR)/$*/flow.log 2>&1; then \
		tail -n 20 $(PNR_DIR)/$*/flow.log; echo "pnr: $* flow failed"; \
	else \
		echo "pnr: checking $* ($$cells cells after synthesis)"; \
		$(call pnr_flow,$*) run RUN_SCRIPT=$(ROOT)/syn/pnr_check.tcl RUN_LOG_NAME_STEM=pnr_check \
			> $(PNR_DIR)/$*/check.tmp 2>&1 && mv $(PNR_DIR)/$*/check.tmp $(PNR_DIR)/$*/check.log || \
			{ tail -n 20 $(PNR_DIR)/$*/check.tmp; echo "pnr: $* check failed"; }; \
	fi

# Synthesize one unit at its layout parameters and print its cells
# This is the first step of a layout run, so a later make pnr-<unit> goes on
# from it.
$(addprefix pnr-synth-,$(MBO_UNITS)): pnr-synth-%:
	@mkdir -p $(PNR_DIR)/$*
	@echo "pnr: synthesis of $* ($(mbo_unit_$*_module) $(call mbo_unit_pnr_params,$*)), log in $(PNR_DIR)/$*/synth.log"
	@$(call pnr_flow,$*) synth > $(PNR_DIR)/$*/synth.log 2>&1 || { tail -n 20 $(PNR_DIR)/$*/synth.log; echo "pnr: $* synthesis failed"; exit 1; }
	@cells=$$($(call pnr_cells,$*)); [ -n "$$cells" ] || { echo "pnr: no cell count for $*"; exit 1; }; \
		echo "pnr: $* has $$cells cells after synthesis (limit $(PNR_MAX_CELLS))"
