# Gate-level checks of the synthesized netlist

GL_DIR         ?= $(BUILD_DIR)/gl
GL_PF_NETLIST  := $(BUILD_DIR)/syn/pf/results/asap7/mbo_nvme_pf/base/1_2_yosys.v
GL_NETLIST     ?= $(GL_PF_NETLIST)
GL_TEST        ?= first_release_rw
GL_SEED        ?= 1
GL_JOBS        ?= 2
GL_UNIT_CYCLES ?= 20000
GL_IVERILOG    ?= iverilog
GL_VVP         ?= vvp
GL_TIME        ?= /usr/bin/time

GL_TB_DIR   := $(GL_DIR)/tb
GL_TB_MK    := $(GL_TB_DIR)/Vtb_top.mk
GL_TB_BIN   := $(GL_TB_DIR)/Vtb_top
GL_RESET    := $(GL_DIR)/gl_reset.vvp
GL_UNIT_DIR := $(GL_DIR)/unit
GL_UNIT_SYN := $(BUILD_DIR)/syn/pf_units/err_merge/results/asap7/mbo_err_merge/base/1_2_yosys.v
GL_UNIT_GL  := $(GL_UNIT_DIR)/mbo_err_merge_gl.v
GL_UNIT_BIN := $(GL_UNIT_DIR)/vl/Vgl_unit_tb
GL_UNIT_VVP := $(GL_UNIT_DIR)/gl_unit.vvp
GL_UNIT_RTL := $(addprefix $(ROOT)/rtl/common/,mbo_pkg.sv mbo_fifo.sv mbo_rr_arb.sv mbo_err_merge.sv)

# Cell models of the installed platform, never copied into the repository
GL_CELL_DIR     := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_CELL_MODELS  := $(sort $(wildcard $(GL_CELL_DIR)/*RVT*.v))
GL_CELL_EMPTY   := $(GL_CELL_DIR)/empty.v
GL_MACRO_MODELS := $(addprefix $(ROOT)/rtl/common/asap7/,$(shell cat $(ROOT)/rtl/common/asap7/asap7_models.f))

# Verilator reads a copy of the cell models without the notifier rows of the flop primitives.
# Verilator ignores timing checks, so a notifier never changes and those rows never match. Kept,
# they give every flop a trigger of its own, and the build time then grows far faster than the
# flop count.
# The copy also puts flop modules with nonblocking updates in place of the flop primitives.
# Verilator schedules a flop primitive apart from the RTL flops and updates its output at once, so
# depending on the design a flop of either kind can sample a value that another has already
# updated at the same edge.
# The copy also drops what only the timing checks read (specify blocks, the gates of the timing
# conditions, the check primitives on the flop inputs and the delayed copies of the pins). Verilator
# ignores timing checks, so none of it reaches an output, but it is 29% of the primitives in the PF
# netlist and Verilator carries it through its early passes. Only the section after "Additional
# timing wires" is dropped, because the cell functions use names of the same form (A__bar).
GL_VL_CELL_DIR := $(GL_DIR)/cells
GL_VL_CELLS    := $(addprefix $(GL_VL_CELL_DIR)/,$(notdir $(GL_CELL_MODELS))) $(ROOT)/dv/gl/gl_cell_flops.sv

# Icarus Verilog reads a copy of the cell models in which each flop primitive sits in a module that
# passes its output on with a nonblocking assignment. A primitive changes its output in the active
# region of the clock edge, so a flop whose clock passes more buffer or gate cells than that of the
# flop feeding it can sample the new value, which make gl-race shows. The primitive itself is kept,
# because the flop modules of the Verilator copy turn an unknown set or reset into a known value.
GL_IV_CELL_DIR := $(GL_DIR)/cells_icarus
GL_IV_CELLS    := $(addprefix $(GL_IV_CELL_DIR)/,$(notdir $(GL_CELL_MODELS))) \
	$(ROOT)/dv/gl/gl_cell_flops_icarus.sv

GL_VFLAGS := --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique --timescale 1ps/1ps
GL_CXX_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
GL_TB_VFLAGS := --cc --exe --main $(GL_VFLAGS) --top-module tb_top -o Vtb_top +define+MBO_GL_NETLIST \
	$(if $(TB_HAVE_TESTS),+define+MBO_HAVE_TESTS) \
	-I$(ROOT)/dv/env -I$(ROOT)/dv/tests -I$(ROOT)/dv/model -I$(ROOT)/dv/tb \
	$(ROOT)/dv/tb/tb_waivers.vlt

# Run a step under GNU time, then print its wall time and the peak of its largest process
gl_timed = $(if $(wildcard $(GL_TIME)),$(GL_TIME) -o $(1) -f '%e %M')
gl_time_note = if [ -s $(1) ]; then awk -v step='$(2)' \
	'END { printf "gl: %s took %d s, peak %.2f GB\n", step, $$1, $$2 / 1048576 }' $(1); fi

# Point out RTL newer than the netlist, which make does not resynthesize by itself
gl_stale_note = newer=$$(find $(ROOT)/rtl -name '*.sv' -newer $(GL_NETLIST) | head -n 1); \
	if [ -n "$$newer" ]; then \
		echo "gl: $${newer\#$(ROOT)/} is newer than the netlist, run make synth-pf to refresh it"; \
	fi

.PHONY: gl gl-race gl-unit gl-test gl-reset gl-cells

gl: gl-race gl-unit gl-reset gl-test

# Check the installed cell models
gl-cells:
	@test -n "$(GL_CELL_MODELS)" -a -f $(GL_CELL_EMPTY) || \
		{ echo "gl: ASAP7 cell models missing in $(GL_CELL_DIR)"; exit 1; }

$(GL_VL_CELL_DIR)/%.v: $(GL_CELL_DIR)/%.v $(ROOT)/dv/gl/gl.mk | gl-cells
	@mkdir -p $(@D)
	@sed -E -e '/^\s*\*(\s+\?)+\s*:\s*\?\s*:\s*x;/d' \
		-e 's/^(\s*)altos_dff \(/\1mbo_gl_dff u_dff (/' \
		-e 's/^(\s*)altos_dff_sr_0 \(/\1mbo_gl_dff_sr u_dff (/' \
		-e '/^\s*\/\/ Additional timing wires/,/^\s*endspecify\b/d' \
		-e '/^\s*specify\b/,/^\s*endspecify\b/d' \
		-e '/^\s*altos_dff\w*_err \(/d' \
		-e '/^\s*wire\s+delayed_[A-Za-z]+(,\s*delayed_[A-Za-z]+)*;/d' \
		-e 's/\bdelayed_//g' $< > $@.tmp
	@! grep -qE '^\s*\*' $@.tmp || { echo "gl: notifier row left in $@"; exit 1; }
	@! grep -qE '^\s*altos_dff(_sr_0)? ' $@.tmp || { echo "gl: flop primitive left in $@"; exit 1; }
	@! grep -qE 'specify|adacond|int_twire_|delayed_|^\s*altos_dff\w*_err ' $@.tmp || \
		{ echo "gl: timing check logic left in $@"; exit 1; }
	@test $$(grep -c '^module' $@.tmp) -eq $$(grep -c '^module' $<) || { echo "gl: module lost in $@"; exit 1; }
	@mv $@.tmp $@

$(GL_IV_CELL_DIR)/%.v: $(GL_CELL_DIR)/%.v $(ROOT)/dv/gl/gl.mk | gl-cells
	@mkdir -p $(@D)
	@sed -E -e 's/^(\s*)altos_dff \(/\1mbo_gl_primitive_dff u_dff (/' \
		-e 's/^(\s*)altos_dff_sr_0 \(/\1mbo_gl_primitive_dff_sr u_dff (/' $< > $@.tmp
	@! grep -qE '^\s*altos_dff(_sr_0)? ' $@.tmp || { echo "gl: flop primitive left in $@"; exit 1; }
	@test $$(grep -c '^module' $@.tmp) -eq $$(grep -c '^module' $<) || { echo "gl: module lost in $@"; exit 1; }
	@mv $@.tmp $@

# Same-edge race of the flops in each simulator
# The unchanged primitives in Icarus must show the race on at least one skewed pair, so that the
# runs on the copies show something.
GL_RACE_DIR := $(GL_DIR)/race
GL_RACE_TB  := $(ROOT)/dv/gl/gl_race_tb.sv

$(GL_RACE_DIR)/primitives.vvp: $(GL_RACE_TB) | gl-cells
	@mkdir -p $(@D)
	@$(GL_IVERILOG) -g2012 -o $@ -s gl_race_tb $(GL_CELL_MODELS) $(GL_CELL_EMPTY) $(GL_RACE_TB) \
		> $(@D)/primitives.log 2>&1 || { tail -n 30 $(@D)/primitives.log; echo "gl: race build failed"; exit 1; }

$(GL_RACE_DIR)/icarus.vvp: $(GL_IV_CELLS) $(GL_RACE_TB) | gl-cells
	@mkdir -p $(@D)
	@$(GL_IVERILOG) -g2012 -o $@ -s gl_race_tb $(GL_IV_CELLS) $(GL_CELL_EMPTY) $(GL_RACE_TB) \
		> $(@D)/icarus.log 2>&1 || { tail -n 30 $(@D)/icarus.log; echo "gl: race build failed"; exit 1; }

$(GL_RACE_DIR)/vl/Vgl_race_tb: $(GL_VL_CELLS) $(GL_RACE_TB) | gl-cells
	@mkdir -p $(@D)
	@echo "gl: verilator race pairs, log in $(@D)/build.log"
	@$(VERILATOR) --binary $(GL_VFLAGS) -j $(GL_JOBS) -MAKEFLAGS "$(GL_CXX_OPT)" \
		--top-module gl_race_tb -o Vgl_race_tb -Mdir $(@D) $(GL_VL_CELLS) $(GL_CELL_EMPTY) $(GL_RACE_TB) \
		> $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; echo "gl: race build failed"; exit 1; }

# Run one set of race pairs: $(call gl_race_run,<name>,<command>)
gl_race_run = echo "gl: race pairs with $(1)"; \
	$(2) > $(GL_RACE_DIR)/$(1).txt 2>&1; rc=$$?; grep '^gl_race' $(GL_RACE_DIR)/$(1).txt; \
	if [ $$rc -ne 0 ] || ! grep -q '^gl_race: PASS' $(GL_RACE_DIR)/$(1).txt; then \
		echo "gl: race pairs with $(1) failed"; exit 1; \
	fi

gl-race: $(GL_RACE_DIR)/primitives.vvp $(GL_RACE_DIR)/icarus.vvp $(GL_RACE_DIR)/vl/Vgl_race_tb
	@$(call gl_race_run,primitives,$(GL_VVP) -n $(GL_RACE_DIR)/primitives.vvp +PRIMITIVES)
	@$(call gl_race_run,icarus,$(GL_VVP) -n $(GL_RACE_DIR)/icarus.vvp)
	@$(call gl_race_run,verilator,$(GL_RACE_DIR)/vl/Vgl_race_tb)

# Synthesize the PF build when its netlist is missing
# A netlist given in GL_NETLIST is taken as it is.
ifeq ($(GL_NETLIST),$(GL_PF_NETLIST))
$(GL_PF_NETLIST):
	@echo "gl: no netlist at $@, running make synth-pf first"
	@$(MAKE) --no-print-directory synth-pf
else
$(GL_NETLIST):
	@echo "gl: netlist $@ missing"
	@exit 1
endif

$(GL_DIR)/netlist.txt: $(GL_NETLIST)
	@mkdir -p $(GL_DIR)
	@grep -q '^module mbo_nvme_pf(' $< || { echo "gl: top mbo_nvme_pf missing from $<"; exit 1; }
	@echo "$$(grep -c '_ASAP7_75t_R ' $<) cells and $$(grep -cE '^\s*fake(ram|regfile)[0-9a-z_]* ' $<) macros" > $@
	@echo "gl: netlist $< has $$(cat $@)"

# Unit netlist against its RTL
# The error merge alone shows in a few minutes that both simulators run the cell models as the
# RTL runs, before the long builds of the whole netlist.
$(GL_UNIT_SYN): $(GL_UNIT_RTL)
	@$(MAKE) --no-print-directory synth-units SYN_BUILD=pf SYN_UNITS=err_merge

$(GL_UNIT_GL): $(GL_UNIT_SYN)
	@mkdir -p $(@D)
	@grep -q '^module mbo_err_merge(' $< || { echo "gl: top mbo_err_merge missing from $<"; exit 1; }
	@sed -e 's/^module mbo_err_merge(/module mbo_err_merge_gl(/' $< > $@
	@echo "gl: error merge netlist has $$(grep -c '_ASAP7_75t_R ' $@) cells"

$(GL_UNIT_BIN): $(GL_UNIT_GL) $(GL_VL_CELLS) $(GL_UNIT_RTL) $(ROOT)/dv/gl/gl_unit_tb.sv | gl-cells
	@mkdir -p $(@D)
	@echo "gl: verilator error merge netlist and RTL, log in $(@D)/build.log"
	@$(VERILATOR) --binary $(GL_VFLAGS) -j $(GL_JOBS) -MAKEFLAGS "$(GL_CXX_OPT)" \
		+define+GL_UNIT_RTL --top-module gl_unit_tb -o Vgl_unit_tb -Mdir $(@D) \
		$(GL_VL_CELLS) $(GL_CELL_EMPTY) $(GL_UNIT_GL) $(GL_UNIT_RTL) $(ROOT)/dv/gl/gl_unit_tb.sv \
		> $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; echo "gl: unit build failed"; exit 1; }

$(GL_UNIT_VVP): $(GL_UNIT_GL) $(GL_IV_CELLS) $(ROOT)/dv/gl/gl_unit_tb.sv | gl-cells
	@echo "gl: iverilog error merge netlist, log in $(GL_UNIT_DIR)/iverilog.log"
	@$(GL_IVERILOG) -g2012 -o $@ -s gl_unit_tb $(GL_IV_CELLS) $(GL_CELL_EMPTY) $(GL_UNIT_GL) \
		$(ROOT)/dv/gl/gl_unit_tb.sv > $(GL_UNIT_DIR)/iverilog.log 2>&1 || \
		{ tail -n 30 $(GL_UNIT_DIR)/iverilog.log; echo "gl: unit iverilog build failed"; exit 1; }

gl-unit: $(GL_UNIT_BIN) $(GL_UNIT_VVP)
	@cd $(GL_UNIT_DIR) && $(GL_UNIT_BIN) +CYCLES=$(GL_UNIT_CYCLES) +TRACE=trace.txt > verilator.log 2>&1; \
	rc=$$?; grep '^gl_unit' verilator.log; \
	if [ $$rc -ne 0 ] || ! grep -q '^gl_unit: PASS' verilator.log; then \
		echo "gl: error merge netlist differs from its RTL in Verilator"; exit 1; \
	fi
	@cd $(GL_UNIT_DIR) && $(GL_VVP) -n $(GL_UNIT_VVP) +TRACE=trace.txt > icarus.log 2>&1; \
	rc=$$?; grep '^gl_unit' icarus.log; \
	if [ $$rc -ne 0 ] || ! grep -q '^gl_unit: PASS' icarus.log; then \
		echo "gl: error merge netlist differs from its RTL in Icarus Verilog"; exit 1; \
	fi

# Compile a verilated testbench: $(call gl_compile,<folder>)
gl_compile = echo "gl: compiling the testbench on $(GL_JOBS) jobs, log in $(1)/compile.log"; \
	$(call gl_timed,$(1)/compile.time) env -u MAKEFLAGS -u MAKEOVERRIDES -u MFLAGS \
		make -C $(1) -f Vtb_top.mk -j $(GL_JOBS) $(GL_CXX_OPT) Vtb_top \
		> $(1)/compile.log 2>&1 || \
		{ tail -n 30 $(1)/compile.log; echo "gl: testbench compile failed"; exit 1; }; \
	$(call gl_time_note,$(1)/compile.time,compile)

# Spread the netlist cells over copies of their modules
# Verilator 5.052 counts the instances of a module once for every instance when it decides what to
# inline, so that step grows with the square of the instance count of one cell. The copies are the
# same model under other names.
GL_SPREAD_DIR     := $(GL_DIR)/spread
GL_SPREAD_NETLIST := $(GL_SPREAD_DIR)/netlist.v
GL_SPREAD_CELLS   := $(GL_SPREAD_DIR)/cells.v
GL_SPREAD_SIZE    ?= 1000

$(GL_SPREAD_NETLIST): $(GL_DIR)/netlist.txt $(GL_VL_CELLS) $(ROOT)/dv/gl/gl_spread.py
	@mkdir -p $(@D)
	@$(GL_PYTHON) $(ROOT)/dv/gl/gl_spread.py --netlist $(GL_NETLIST) --cells $(filter %.v,$(GL_VL_CELLS)) \
		--per-copy $(GL_SPREAD_SIZE) --out-netlist $@.tmp --out-cells $(GL_SPREAD_CELLS) || \
		{ rm -f $@.tmp; echo "gl: spreading the netlist cells failed"; exit 1; }
	@mv $@.tmp $@

# Top-level test on the netlist
# Verilate and compile in two steps, so that the front end has freed its memory before the
# compiler starts.
$(GL_TB_MK): $(GL_SPREAD_NETLIST) $(GL_VL_CELLS) $(GL_MACRO_MODELS) $(TB_ENV_FILES) | gl-cells
	@mkdir -p $(GL_TB_DIR)
	@echo "gl: verilator netlist testbench, log in $(GL_TB_DIR)/verilate.log"
	@$(call gl_timed,$(GL_TB_DIR)/verilate.time) $(VERILATOR) $(GL_TB_VFLAGS) -Mdir $(GL_TB_DIR) \
		$(GL_VL_CELLS) $(GL_CELL_EMPTY) $(GL_SPREAD_CELLS) $(GL_MACRO_MODELS) $(GL_SPREAD_NETLIST) \
		$(ROOT)/rtl/common/mbo_pkg.sv $(TB_ENV_FILES) > $(GL_TB_DIR)/verilate.log 2>&1 || \
		{ tail -n 30 $(GL_TB_DIR)/verilate.log; $(call gl_time_note,$(GL_TB_DIR)/verilate.time,verilator); \
		echo "gl: verilator failed"; exit 1; }
	@$(call gl_time_note,$(GL_TB_DIR)/verilate.time,verilator)

$(GL_TB_BIN): $(GL_TB_MK)
	@$(call gl_compile,$(GL_TB_DIR))

gl-test: $(GL_TB_BIN)
	@$(gl_stale_note)
	@echo "gl: $(GL_TEST) seed $(GL_SEED) on the netlist, log in $(GL_DIR)/$(GL_TEST).log"
	@$(call gl_timed,$(GL_DIR)/$(GL_TEST).time) $(GL_TB_BIN) +TEST=$(GL_TEST) +SEED=$(GL_SEED) \
		> $(GL_DIR)/$(GL_TEST).log 2>&1; rc=$$?; \
	$(call gl_time_note,$(GL_DIR)/$(GL_TEST).time,$(GL_TEST)); \
	if [ $$rc -eq 0 ] && grep -q '^PASS' $(GL_DIR)/$(GL_TEST).log && ! grep -q '^FAIL' $(GL_DIR)/$(GL_TEST).log; then \
		grep -E '^$(GL_TEST): ' $(GL_DIR)/$(GL_TEST).log; \
		echo "gl: $(GL_TEST) passed on the netlist"; \
	else \
		tail -n 20 $(GL_DIR)/$(GL_TEST).log; echo "gl: $(GL_TEST) failed on the netlist (exit $$rc)"; exit 1; \
	fi

# Reset from unknown state in Icarus
$(GL_RESET): $(GL_DIR)/netlist.txt $(GL_IV_CELLS) $(ROOT)/dv/gl/gl_reset_tb.sv | gl-cells
	@echo "gl: iverilog reset check, log in $(GL_DIR)/gl_reset_build.log"
	@$(call gl_timed,$(GL_DIR)/gl_reset_build.time) $(GL_IVERILOG) -g2012 -o $@ -s gl_reset_tb \
		$(GL_IV_CELLS) $(GL_CELL_EMPTY) $(GL_MACRO_MODELS) $(GL_NETLIST) \
		$(ROOT)/dv/gl/gl_reset_tb.sv > $(GL_DIR)/gl_reset_build.log 2>&1 || \
		{ tail -n 30 $(GL_DIR)/gl_reset_build.log; echo "gl: iverilog build failed"; exit 1; }
	@$(call gl_time_note,$(GL_DIR)/gl_reset_build.time,iverilog)

gl-reset: $(GL_RESET)
	@$(gl_stale_note)
	@$(call gl_timed,$(GL_DIR)/gl_reset.time) $(GL_VVP) -n $(GL_RESET) > $(GL_DIR)/gl_reset.log 2>&1; \
	rc=$$?; cat $(GL_DIR)/gl_reset.log; $(call gl_time_note,$(GL_DIR)/gl_reset.time,reset run); \
	if [ $$rc -ne 0 ] || ! grep -q '^gl_reset: PASS' $(GL_DIR)/gl_reset.log; then \
		echo "gl: reset check failed"; exit 1; \
	fi

# Top-level test with chosen units replaced by their own netlists
# Each unit netlist comes from make synth-units and sits behind a wrapper with the RTL ports and
# parameters, so the RTL top instantiates it unchanged. The checkers and cover points bound inside
# a replaced unit are left out, and every other one stays.
GL_UNITS        ?= err_merge ctrl host_port
gl_empty        :=
gl_space        := $(gl_empty) $(gl_empty)
GL_PYTHON       ?= python3
GL_SHADOW       ?= 0
GL_UNITS_NAME   := $(or $(subst $(gl_space),-,$(sort $(GL_UNITS))),rtl)$(if $(filter 1,$(GL_SHADOW)),-shadow)
GL_UNITS_DIR    := $(GL_DIR)/units/$(GL_UNITS_NAME)
GL_UNITS_TB_DIR := $(GL_UNITS_DIR)/tb
GL_UNITS_TB_MK  := $(GL_UNITS_TB_DIR)/Vtb_top.mk
GL_UNITS_TB_BIN := $(GL_UNITS_TB_DIR)/Vtb_top

gl_unit_module  = $(mbo_unit_$(1)_module)
gl_unit_netlist = $(BUILD_DIR)/syn/pf_units/$(1)/results/asap7/$(call gl_unit_module,$(1))/base/1_2_yosys.v
gl_unit_rtl     = $(firstword $(shell grep -lE '^module $(call gl_unit_module,$(1))\b' \
	$(ROOT)/rtl/*/*.sv))
gl_unit_wrapper = $(GL_UNITS_DIR)/$(call gl_unit_module,$(1))_wrap.sv
gl_unit_gate    = $(GL_UNITS_DIR)/$(call gl_unit_module,$(1))_gl.v
gl_unit_shadow  = $(GL_UNITS_DIR)/$(call gl_unit_module,$(1))_rtl.sv

# Modules whose bound checkers go with a replaced unit, the whole folder of a unit of its own
gl_unit_bound = $(if $(filter common,$(notdir $(patsubst %/,%,$(dir $(call gl_unit_rtl,$(1)))))),$(call \
	gl_unit_module,$(1)),$(shell sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' \
	$(dir $(call gl_unit_rtl,$(1)))*.sv))

# Expand a file list, following -F lists relative to their own folder
gl_file_list = $(foreach entry,$(shell sed -e 's|//.*||' -e 's|^-F[[:space:]]*|-F:|' $(1)),$(if \
	$(filter -F:%,$(entry)),$(call gl_file_list,$(abspath $(dir $(1))$(entry:-F:%=%))),$(abspath \
	$(dir $(1))$(entry))))

GL_UNITS_BAD   := $(filter-out $(MBO_BUILD_UNITS_pf),$(GL_UNITS))
ifneq ($(filter gl-test-units,$(MAKECMDGOALS)),)
ifneq ($(GL_UNITS_BAD),)
$(error gl: $(GL_UNITS_BAD) not a unit of the PF build, choose from $(MBO_BUILD_UNITS_pf))
endif
endif
GL_UNITS_RTL   := $(foreach unit,$(GL_UNITS),$(call gl_unit_rtl,$(unit)))
GL_UNITS_BOUND := $(sort $(foreach unit,$(GL_UNITS),$(call gl_unit_bound,$(unit))))
GL_UNITS_WRAP  := $(foreach unit,$(GL_UNITS),$(call gl_unit_wrapper,$(unit)))
GL_UNITS_GATE  := $(foreach unit,$(GL_UNITS),$(call gl_unit_gate,$(unit)))
GL_UNITS_SHADOW := $(if $(filter 1,$(GL_SHADOW)),$(foreach unit,$(GL_UNITS),$(call gl_unit_shadow,$(unit))))
GL_UNITS_FILES := $(filter-out $(GL_UNITS_RTL),$(call gl_file_list,$(ROOT)/rtl/top/mbo_nvme_pf.f))

# Bound checker and cover point files, with the binds into replaced units taken out
GL_BIND_SOURCES := $(filter %_bind.sv,$(TB_SVA) $(sort $(wildcard $(ROOT)/dv/coverage/*.sv)))
GL_BIND_FILES   := $(addprefix $(GL_UNITS_DIR)/bind/,$(notdir $(GL_BIND_SOURCES)))
GL_CHECK_FILES  := $(filter-out %_bind.sv,$(TB_SVA) $(sort $(wildcard $(ROOT)/dv/coverage/*.sv)))

GL_UNITS_VFLAGS := --cc --exe --main $(GL_VFLAGS) --top-module tb_top -o Vtb_top \
	--coverage-user $(ROOT)/dv/coverage/cov_waivers.vlt \
	$(if $(TB_HAVE_TESTS),+define+MBO_HAVE_TESTS) \
	-I$(ROOT)/dv/env -I$(ROOT)/dv/tests -I$(ROOT)/dv/model -I$(ROOT)/dv/tb \
	$(ROOT)/dv/tb/tb_waivers.vlt

# Wrap one unit netlist, synthesizing the unit first when its netlist is missing
# With GL_SHADOW=1 the wrapper also runs a renamed copy of the unit's RTL on the same inputs and
# prints the first four differences of each output, to find where a failing run leaves the RTL. The
# differences are printed only and never change the verdict.
# The error merge netlist already has its rule from the unit check above.
define gl_unit_rules
ifneq ($(call gl_unit_netlist,$(1)),$(GL_UNIT_SYN))
$(call gl_unit_netlist,$(1)):
	@echo "gl: no netlist of $(1), running make synth-units SYN_UNITS=$(1) first"
	@$$(MAKE) --no-print-directory synth-units SYN_BUILD=pf SYN_UNITS=$(1)
endif

$(call gl_unit_wrapper,$(1)): $(call gl_unit_netlist,$(1)) $(call gl_unit_rtl,$(1)) \
		$(ROOT)/dv/gl/gl_wrap.py $(ROOT)/syn/units.mk
	@mkdir -p $$(@D)
	@$(GL_PYTHON) $(ROOT)/dv/gl/gl_wrap.py --module $(call gl_unit_module,$(1)) \
		--rtl $(call gl_unit_rtl,$(1)) --netlist $(call gl_unit_netlist,$(1)) \
		--params "$(call mbo_unit_params,$(1),pf)" \
		--out-netlist $(call gl_unit_gate,$(1)) --out-wrapper $$@ \
		$(if $(filter 1,$(GL_SHADOW)),--shadow $(call gl_unit_shadow,$(1)))
	@newer=$$$$(find $(ROOT)/rtl -name '*.sv' -newer $(call gl_unit_netlist,$(1)) | head -n 1); \
	if [ -n "$$$$newer" ]; then \
		echo "gl: $$$${newer#$(ROOT)/} is newer than the $(1) netlist, run make synth-units SYN_UNITS=$(1)"; \
	fi
endef
$(foreach unit,$(GL_UNITS),$(eval $(call gl_unit_rules,$(unit))))

$(GL_UNITS_DIR)/bind/%.sv: $(GL_BIND_SOURCES) $(ROOT)/dv/gl/gl.mk
	@mkdir -p $(@D)
	@src=$(filter %/$*.sv,$(GL_BIND_SOURCES)); \
	awk -v drop=" $(GL_UNITS_BOUND) " ' \
		/^bind / { skip = index(drop, " " $$2 " ") > 0 } \
		!skip { print } \
		skip && /\);[[:space:]]*$$/ { skip = 0 } \
	' $$src > $@.tmp
	@if grep -qE '^bind ($(subst $(gl_space),|,$(strip $(GL_UNITS_BOUND) none_left)))\b' $@.tmp; then \
		echo "gl: a bind into a replaced unit is left in $@"; exit 1; \
	fi
	@kept=$$(grep -c '^bind ' $@.tmp); all=$$(grep -c '^bind ' $(filter %/$*.sv,$(GL_BIND_SOURCES))); \
	if [ $$kept -ne $$all ]; then echo "gl: $*.sv keeps $$kept of its $$all binds"; fi
	@mv $@.tmp $@

$(GL_UNITS_TB_MK): $(GL_UNITS_WRAP) $(GL_BIND_FILES) $(GL_VL_CELLS) $(TB_DEPS) | gl-cells
	@mkdir -p $(GL_UNITS_TB_DIR)
	@echo "gl: verilator testbench with netlists of $(or $(GL_UNITS),no unit), log in $(GL_UNITS_TB_DIR)/verilate.log"
	@$(call gl_timed,$(GL_UNITS_TB_DIR)/verilate.time) $(VERILATOR) $(GL_UNITS_VFLAGS) -Mdir $(GL_UNITS_TB_DIR) \
		$(if $(GL_UNITS),$(GL_VL_CELLS) $(GL_CELL_EMPTY)) $(GL_MACRO_MODELS) $(GL_UNITS_FILES) \
		$(GL_UNITS_GATE) $(GL_UNITS_WRAP) $(GL_UNITS_SHADOW) $(GL_CHECK_FILES) $(GL_BIND_FILES) $(TB_ENV_FILES) \
		> $(GL_UNITS_TB_DIR)/verilate.log 2>&1 || \
		{ tail -n 30 $(GL_UNITS_TB_DIR)/verilate.log; echo "gl: verilator failed"; exit 1; }
	@$(call gl_time_note,$(GL_UNITS_TB_DIR)/verilate.time,verilator)

$(GL_UNITS_TB_BIN): $(GL_UNITS_TB_MK)
	@$(call gl_compile,$(GL_UNITS_TB_DIR))

.PHONY: gl-test-units

gl-test-units: $(GL_UNITS_TB_BIN)
	@echo "gl: $(GL_TEST) seed $(GL_SEED) with netlists of $(or $(GL_UNITS),no unit), log in $(GL_UNITS_DIR)/$(GL_TEST).log"
	@$(call gl_timed,$(GL_UNITS_DIR)/$(GL_TEST).time) $(GL_UNITS_TB_BIN) +TEST=$(GL_TEST) +SEED=$(GL_SEED) \
		+verilator+coverage+file+$(GL_UNITS_DIR)/$(GL_TEST).dat > $(GL_UNITS_DIR)/$(GL_TEST).log 2>&1; rc=$$?; \
	$(call gl_time_note,$(GL_UNITS_DIR)/$(GL_TEST).time,$(GL_TEST)); \
	if [ $$rc -eq 0 ] && grep -q '^PASS' $(GL_UNITS_DIR)/$(GL_TEST).log && \
		! grep -q '^FAIL' $(GL_UNITS_DIR)/$(GL_TEST).log; then \
		grep -E '^$(GL_TEST): ' $(GL_UNITS_DIR)/$(GL_TEST).log; \
		echo "gl: $(GL_TEST) passed with netlists of $(or $(GL_UNITS),no unit)"; \
	else \
		tail -n 20 $(GL_UNITS_DIR)/$(GL_TEST).log; \
		echo "gl: $(GL_TEST) failed with netlists of $(or $(GL_UNITS),no unit) (exit $$rc)"; exit 1; \
	fi
