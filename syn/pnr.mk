# Layout of each unit

PNR_DIR   ?= $(BUILD_DIR)/pnr
PNR_UNITS ?= $(MBO_UNITS)
PNR_CORES ?= 4
PNR_MAX_CELLS ?= 40000

include $(ROOT)/syn/units.mk

# Runs of the flow: every unit that is laid out whole, and every piece
PNR_RUNS = $(filter-out $(MBO_SPLIT_UNITS),$(MBO_UNITS)) $(MBO_PIECES)

# Run one target of the flow for a unit or piece
# $(call pnr_flow,<run>[,<folder>[,<flow variables>]]) works in $(PNR_DIR)/<run> by default.
# Clear the make flags so that variables given to this make do not leak into
# the flow. Set TMPDIR and TERM, because Yosys's abc can hang with a long
# TMPDIR or an unset TERM.
pnr_folder = $(or $(2),$(PNR_DIR)/$(1))
pnr_flow = env -u MAKEFLAGS -u MAKEOVERRIDES -u MFLAGS TMPDIR=/tmp TERM=dumb \
	MBO_BUILD=$(call mbo_unit_build,$(1)) MBO_UNIT=$(1) MBO_UNIT_PARAMS='$(call mbo_unit_pnr_params,$(1))' \
	make --no-print-directory -C $(call pnr_folder,$(1),$(2)) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(ROOT)/syn/config.mk WORK_HOME=$(call pnr_folder,$(1),$(2)) NUM_CORES=$(PNR_CORES) $(3)

# Cells of a synthesized run, from the flow's statistics
pnr_stat = $(call pnr_folder,$(1),$(2))/reports/asap7/$(mbo_unit_$(1)_module)/base/synth_stat.txt
pnr_cells = awk '/ cells$$/ { print $$1; exit }' $(call pnr_stat,$(1))

# Report arguments, a unit in pieces as <unit>=<piece>,<piece>
pnr_comma = ,
pnr_report_units = $(foreach unit,$(PNR_UNITS),$(if $(filter $(unit),$(MBO_SPLIT_UNITS)),$(unit)=$(subst \
	$() $(),$(pnr_comma),$(call mbo_unit_piece_runs,$(unit))),$(unit)))

.PHONY: pnr pnr-report $(addprefix pnr-,$(MBO_UNITS) $(MBO_PIECES)) \
	$(addprefix pnr-synth-,$(MBO_UNITS) $(MBO_PIECES)) $(addprefix pnr-hier-,$(MBO_UNITS) $(MBO_PIECES)) \
	$(addprefix pnr-time-,$(MBO_UNITS) $(MBO_PIECES))

pnr: $(addprefix pnr-,$(PNR_UNITS))
	@$(MAKE) --no-print-directory pnr-report

pnr-report:
	@python3 $(ROOT)/syn/pnr_report.py $(PNR_DIR) $(pnr_report_units)

# Synthesize one unit or piece at its layout parameters and check its cells
# This is the first step of a layout run, so a later make pnr-<unit> goes on
# from it. A run past the limit fails, because the machine cannot hold its
# layout. The flow does not track the parameters, so a change of them clears
# the folder of the run before.
$(addprefix pnr-synth-,$(MBO_UNITS) $(MBO_PIECES)): pnr-synth-%:
	@mkdir -p $(PNR_DIR)/$*
	@params='$(call mbo_unit_pnr_params,$*)'; \
		if [ -f $(PNR_DIR)/$*/params.txt ] && [ "$$(cat $(PNR_DIR)/$*/params.txt)" != "$$params" ]; then \
			echo "pnr: $* parameters changed, starting again"; \
			rm -rf $(addprefix $(PNR_DIR)/$*/,logs objects reports results); \
		fi; \
		echo "$$params" > $(PNR_DIR)/$*/params.txt
	@echo "pnr: synthesis of $* ($(mbo_unit_$*_module) $(call mbo_unit_pnr_params,$*)), log in $(PNR_DIR)/$*/synth.log"
	@$(call pnr_flow,$*) synth > $(PNR_DIR)/$*/synth.log 2>&1 || { tail -n 20 $(PNR_DIR)/$*/synth.log; echo "pnr: $* synthesis failed"; exit 1; }
	@cells=$$($(call pnr_cells,$*)); [ -n "$$cells" ] || { echo "pnr: no cell count for $*"; exit 1; }; \
		echo "pnr: $* has $$cells cells after synthesis (limit $(PNR_MAX_CELLS))"; \
		[ "$$cells" -le $(PNR_MAX_CELLS) ] || { echo "pnr: $* is over the limit, set a reduced size or lay it out in pieces"; exit 1; }

# Lay out one unit or piece, then check the routed result
# A rerun goes on from the last finished step of the flow and keeps the log of
# the run before it. A failed run does not stop the other units. It leaves no
# check log, so the report fails on its missing figures.
$(addprefix pnr-,$(PNR_RUNS)): pnr-%:
	@mkdir -p $(PNR_DIR)/$*
	@rm -f $(PNR_DIR)/$*/check.log
	@if [ -f $(PNR_DIR)/$*/flow.log ]; then mv -f $(PNR_DIR)/$*/flow.log $(PNR_DIR)/$*/flow.previous.log; fi
	@echo "pnr: $* ($(mbo_unit_$*_module) $(call mbo_unit_pnr_params,$*)) on $(PNR_CORES) cores, log in $(PNR_DIR)/$*/flow.log"
	@if ! $(MAKE) --no-print-directory pnr-synth-$*; then \
		echo "pnr: $* stopped after synthesis"; \
	elif ! $(call pnr_flow,$*) finish > $(PNR_DIR)/$*/flow.log 2>&1; then \
		tail -n 20 $(PNR_DIR)/$*/flow.log; echo "pnr: $* flow failed"; \
	else \
		echo "pnr: checking $*"; \
		$(call pnr_flow,$*) run RUN_SCRIPT=$(ROOT)/syn/pnr_check.tcl RUN_LOG_NAME_STEM=pnr_check \
			> $(PNR_DIR)/$*/check.tmp 2>&1 && mv $(PNR_DIR)/$*/check.tmp $(PNR_DIR)/$*/check.log || \
			{ tail -n 20 $(PNR_DIR)/$*/check.tmp; echo "pnr: $* check failed"; }; \
	fi

# Lay out a unit in pieces, one piece after another
$(addprefix pnr-,$(MBO_SPLIT_UNITS)): pnr-%:
	@echo "pnr: $* in pieces: $(call mbo_unit_piece_runs,$*)"
	@$(foreach piece,$(call mbo_unit_piece_runs,$*),$(MAKE) --no-print-directory pnr-$(piece);)

# Synthesize a unit or piece with its hierarchy kept and print the cells of each instance
# Keeping the hierarchy stops optimization across the instance ports, so the
# sum comes out above the flat count of make pnr-synth-<unit>.
$(addprefix pnr-hier-,$(MBO_UNITS) $(MBO_PIECES)): pnr-hier-%:
	@rm -rf $(PNR_DIR)/hier/$*
	@mkdir -p $(PNR_DIR)/hier/$*
	@echo "pnr: synthesis of $* ($(mbo_unit_$*_module) $(call mbo_unit_pnr_params,$*)) with its hierarchy kept, log in $(PNR_DIR)/hier/$*/synth.log"
	@$(call pnr_flow,$*,$(PNR_DIR)/hier/$*,SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=0) synth > $(PNR_DIR)/hier/$*/synth.log 2>&1 || \
		{ tail -n 20 $(PNR_DIR)/hier/$*/synth.log; echo "pnr: $* synthesis failed"; exit 1; }
	@python3 $(ROOT)/syn/pnr_report.py --hierarchy $(call pnr_stat,$*,$(PNR_DIR)/hier/$*) $(PNR_MAX_CELLS)

# Time a unit or piece after its layout synthesis, as make synth-units times a unit
# The port budgets of the constraints apply to a piece as they do to a unit.
$(addprefix pnr-time-,$(MBO_UNITS) $(MBO_PIECES)): pnr-time-%: pnr-synth-%
	$(call syn_scripts,$(PNR_DIR)/timing_summary.sh,SYN_UNITS_SH)
	@rm -f $(PNR_DIR)/$*/timing_*.log
	@$(call syn_timing,$(call pnr_flow,$*),$(PNR_DIR)/$*,$*)
	@bash $(PNR_DIR)/timing_summary.sh $(PNR_DIR) $(call mbo_unit_build,$*) "$(SYN_CORNERS)" $*
