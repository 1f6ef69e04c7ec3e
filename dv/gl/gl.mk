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
GL_VL_CELL_DIR := $(GL_DIR)/cells
GL_VL_CELLS    := $(addprefix $(GL_VL_CELL_DIR)/,$(notdir $(GL_CELL_MODELS)))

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

.PHONY: gl gl-unit gl-test gl-reset gl-cells

gl: gl-unit gl-reset gl-test

# Check the installed cell models
gl-cells:
	@test -n "$(GL_CELL_MODELS)" -a -f $(GL_CELL_EMPTY) || \
		{ echo "gl: ASAP7 cell models missing in $(GL_CELL_DIR)"; exit 1; }

$(GL_VL_CELL_DIR)/%.v: $(GL_CELL_DIR)/%.v | gl-cells
	@mkdir -p $(@D)
	@sed -E '/^\s*\*(\s+\?)+\s*:\s*\?\s*:\s*x;/d' $< > $@.tmp
	@! grep -qE '^\s*\*' $@.tmp || { echo "gl: notifier row left in $@"; exit 1; }
	@mv $@.tmp $@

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

$(GL_UNIT_VVP): $(GL_UNIT_GL) $(ROOT)/dv/gl/gl_unit_tb.sv | gl-cells
	@echo "gl: iverilog error merge netlist, log in $(GL_UNIT_DIR)/iverilog.log"
	@$(GL_IVERILOG) -g2012 -o $@ -s gl_unit_tb $(GL_CELL_MODELS) $(GL_CELL_EMPTY) $(GL_UNIT_GL) \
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

# Top-level test on the netlist
# Verilate and compile in two steps, so that the front end has freed its memory before the
# compiler starts.
$(GL_TB_MK): $(GL_DIR)/netlist.txt $(GL_VL_CELLS) $(GL_MACRO_MODELS) $(TB_ENV_FILES) | gl-cells
	@mkdir -p $(GL_TB_DIR)
	@echo "gl: verilator netlist testbench, log in $(GL_TB_DIR)/verilate.log"
	@$(call gl_timed,$(GL_TB_DIR)/verilate.time) $(VERILATOR) $(GL_TB_VFLAGS) -Mdir $(GL_TB_DIR) \
		$(GL_VL_CELLS) $(GL_CELL_EMPTY) $(GL_MACRO_MODELS) $(GL_NETLIST) \
		$(ROOT)/rtl/common/mbo_pkg.sv $(TB_ENV_FILES) > $(GL_TB_DIR)/verilate.log 2>&1 || \
		{ tail -n 30 $(GL_TB_DIR)/verilate.log; echo "gl: verilator failed"; exit 1; }
	@$(call gl_time_note,$(GL_TB_DIR)/verilate.time,verilator)

$(GL_TB_BIN): $(GL_TB_MK)
	@echo "gl: compiling the testbench on $(GL_JOBS) jobs, log in $(GL_TB_DIR)/compile.log"
	@$(call gl_timed,$(GL_TB_DIR)/compile.time) env -u MAKEFLAGS -u MAKEOVERRIDES -u MFLAGS \
		make -C $(GL_TB_DIR) -f Vtb_top.mk -j $(GL_JOBS) $(GL_CXX_OPT) Vtb_top \
		> $(GL_TB_DIR)/compile.log 2>&1 || \
		{ tail -n 30 $(GL_TB_DIR)/compile.log; echo "gl: testbench compile failed"; exit 1; }
	@$(call gl_time_note,$(GL_TB_DIR)/compile.time,compile)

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
$(GL_RESET): $(GL_DIR)/netlist.txt $(ROOT)/dv/gl/gl_reset_tb.sv | gl-cells
	@echo "gl: iverilog reset check, log in $(GL_DIR)/gl_reset_build.log"
	@$(call gl_timed,$(GL_DIR)/gl_reset_build.time) $(GL_IVERILOG) -g2012 -o $@ -s gl_reset_tb \
		$(GL_CELL_MODELS) $(GL_CELL_EMPTY) $(GL_MACRO_MODELS) $(GL_NETLIST) \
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
