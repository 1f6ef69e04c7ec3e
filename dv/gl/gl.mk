# Gate-level checks of the synthesized netlist

GL_DIR      ?= $(BUILD_DIR)/gl
GL_FUNCS    ?= 1
GL_IOQ      ?= 16
GL_TEST     ?= first_release_rw
GL_SEED     ?= 1
GL_CORES    ?= 2
GL_IVERILOG ?= iverilog
GL_VVP      ?= vvp

GL_PARAMS  := NUM_FUNCS $(GL_FUNCS) IOQ_PER_FUNC $(GL_IOQ)
GL_SYN_DIR := $(GL_DIR)/syn
GL_YOSYS_V := $(GL_SYN_DIR)/results/asap7/mbo_nvme/base/1_2_yosys.v
GL_NETLIST := $(GL_DIR)/mbo_nvme_pf_gl.v
GL_TB_DIR  := $(GL_DIR)/tb
GL_TB_BIN  := $(GL_TB_DIR)/Vtb_top
GL_RESET   := $(GL_DIR)/gl_reset.vvp

# Cell models of the installed platform, never copied into the repository
GL_CELL_DIR    := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_CELL_MODELS := $(sort $(wildcard $(GL_CELL_DIR)/*RVT*.v)) $(wildcard $(GL_CELL_DIR)/empty.v)
GL_MACRO_MODELS := $(addprefix $(ROOT)/rtl/common/asap7/,$(shell cat $(ROOT)/rtl/common/asap7/asap7_models.f))

GL_RTL := $(shell find $(ROOT)/rtl -type f \( -name '*.sv' -o -name '*.f' \) -not -path '*/asap7/*')

GL_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(GL_CORES) \
	--x-assign unique --x-initial unique \
	--top-module tb_top -o Vtb_top --timescale 1ps/1ps \
	-CFLAGS -O1 \
	$(if $(TB_HAVE_TESTS),+define+MBO_HAVE_TESTS) \
	-I$(ROOT)/dv/env -I$(ROOT)/dv/tests -I$(ROOT)/dv/model -I$(ROOT)/dv/tb \
	$(ROOT)/dv/tb/tb_waivers.vlt

.PHONY: gl gl-syn gl-test gl-reset

gl: gl-test gl-reset

gl-syn: $(GL_NETLIST)

# Synthesize the reduced build
# Run the flow on the generic top with the sizes set, then give the netlist the
# PF top's name so that the testbench takes it unchanged.
$(GL_NETLIST): $(GL_RTL) $(ROOT)/syn/config.mk $(ROOT)/syn/units.mk $(ROOT)/syn/constraints.sdc
	@test -d $(GL_CELL_DIR) || { echo "gl: cell models missing in $(GL_CELL_DIR)"; exit 1; }
	@mkdir -p $(GL_SYN_DIR)
	@echo "gl: yosys mbo_nvme at $(GL_FUNCS) function, $(GL_IOQ) I/O queue pairs, log in $(GL_SYN_DIR)/synth.log"
	@env -u MAKEFLAGS -u MAKEOVERRIDES -u MFLAGS TMPDIR=/tmp TERM=dumb MBO_BUILD=pf MBO_UNIT=nvme \
		MBO_UNIT_PARAMS='$(GL_PARAMS)' make --no-print-directory -C $(GL_SYN_DIR) \
		-f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk WORK_HOME=$(GL_SYN_DIR) \
		NUM_CORES=$(GL_CORES) synth > $(GL_SYN_DIR)/synth.log 2>&1 || \
		{ tail -n 20 $(GL_SYN_DIR)/synth.log; echo "gl: synthesis failed"; exit 1; }
	@grep -q '^module mbo_nvme(' $(GL_YOSYS_V) || { echo "gl: top mbo_nvme missing from $(GL_YOSYS_V)"; exit 1; }
	@sed -e 's/^module mbo_nvme(/module mbo_nvme_pf(/' $(GL_YOSYS_V) > $@.tmp
	@mv $@.tmp $@
	@echo "gl: netlist $@ has $$(grep -c '_ASAP7_75t_R ' $@) cells"

# Top-level test on the netlist
$(GL_TB_BIN): $(GL_NETLIST) $(TB_ENV_FILES)
	@mkdir -p $(GL_TB_DIR)
	@echo "gl: verilator netlist testbench, log in $(GL_TB_DIR)/build.log"
	@$(VERILATOR) $(GL_VFLAGS) -Mdir $(GL_TB_DIR) $(GL_CELL_MODELS) $(GL_MACRO_MODELS) $(GL_NETLIST) \
		$(ROOT)/rtl/common/mbo_pkg.sv $(TB_ENV_FILES) > $(GL_TB_DIR)/build.log 2>&1 || \
		{ tail -n 30 $(GL_TB_DIR)/build.log; echo "gl: testbench build failed"; exit 1; }

gl-test: $(GL_TB_BIN)
	@echo "gl: $(GL_TEST) seed $(GL_SEED) on the netlist, log in $(GL_DIR)/$(GL_TEST).log"
	@$(GL_TB_BIN) +TEST=$(GL_TEST) +SEED=$(GL_SEED) > $(GL_DIR)/$(GL_TEST).log 2>&1; rc=$$?; \
	if [ $$rc -eq 0 ] && grep -q '^PASS' $(GL_DIR)/$(GL_TEST).log && ! grep -q '^FAIL' $(GL_DIR)/$(GL_TEST).log; then \
		echo "gl: $(GL_TEST) passed on the netlist"; \
	else \
		tail -n 20 $(GL_DIR)/$(GL_TEST).log; echo "gl: $(GL_TEST) failed on the netlist (exit $$rc)"; exit 1; \
	fi

# Reset from unknown state in Icarus
$(GL_RESET): $(GL_NETLIST) $(ROOT)/dv/gl/gl_reset_tb.sv
	@echo "gl: iverilog reset check, log in $(GL_DIR)/gl_reset_build.log"
	@$(GL_IVERILOG) -g2012 -o $@ -s gl_reset_tb $(GL_CELL_MODELS) $(GL_MACRO_MODELS) $(GL_NETLIST) \
		$(ROOT)/dv/gl/gl_reset_tb.sv > $(GL_DIR)/gl_reset_build.log 2>&1 || \
		{ tail -n 30 $(GL_DIR)/gl_reset_build.log; echo "gl: iverilog build failed"; exit 1; }

gl-reset: $(GL_RESET)
	@$(GL_VVP) -n $(GL_RESET) > $(GL_DIR)/gl_reset.log 2>&1; rc=$$?; cat $(GL_DIR)/gl_reset.log; \
	if [ $$rc -ne 0 ] || ! grep -q '^gl_reset: PASS' $(GL_DIR)/gl_reset.log; then \
		echo "gl: reset check failed"; exit 1; \
	fi
