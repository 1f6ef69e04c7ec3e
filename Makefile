# Maribo-NVMe build, lint and test

SHELL := bash
ROOT := $(abspath .)
BUILD_DIR ?= $(ROOT)/build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
JOBS ?= $(shell nproc)

# Compiler cache for the C++ of every Verilator build (CCACHE=0 leaves it out)
# Every build compiles the same Verilator runtime, and a planted fault changes one file of its
# bench, so the cache in the build folder serves most objects after the first build. The planted
# fault builds inherit the folder through the environment.
CCACHE ?= $(if $(shell command -v ccache),1,0)
ifeq ($(CCACHE),1)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_MAXSIZE := 5G

# Take the include list of a compile from the compiler's dependency file
# Without this, every miss also runs the preprocessor, which with an empty cache costs about 8% of
# a bench build (126 against 117 CPU seconds for tb_mbo_cmd_parse, the same as without ccache).
export CCACHE_DEPEND := 1
endif

BUILDS := pf sriov
RTL_LIST = rtl/top/mbo_nvme_$(1).f
MODEL_LIST := rtl/common/asap7/asap7_models.f
LINT_WAIVERS := rtl/lint/waivers.vlt

# Line, branch and cover-point instrumentation of the suite's binaries (COVERAGE=0 leaves it out)
COVERAGE ?= 1
COV_DIR := $(BUILD_DIR)/cov
COV_FLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user)
cov-arg = $(if $(filter 1,$(COVERAGE)), +verilator+coverage+file+$(COV_DIR)/$(1).dat)

# Simulation flags shared by every testbench, with the optimisation of the model's fast code
sim-verilate-flags = --timing --assert -Wall -Wno-fatal -j $(JOBS) \
	--x-assign unique --x-initial unique -O2
sim-make-flags = OPT_FAST=$(1) OPT_SLOW=-O0 OPT_GLOBAL=-O1
sim-flags = --binary $(sim-verilate-flags) -MAKEFLAGS "$(call sim-make-flags,$(1))"
SIM_FLAGS := $(call sim-flags,-O1)

# Compile the short unit benches at -O0
# A short bench spends most of its CPU time in the compiler, which -O0 cuts by about a third while
# the run takes three to five times as long. The benches that run long keep -O1, and so do those
# that carry planted faults, because a planted fault recompiles only a file or two and then runs,
# often to the watchdog. The layout-size list bench stays at -O0 even so, because at -O1, ungrouped
# and with its sequence files at -O0, it took 66 s more CPU to build for a run only 49 s shorter.
UNIT_LONG_RUNS := \
	sq_arb \
	tb_mbo_prp_walk_list \
	tb_mbo_wr_mover \
	tb_mbo_wr_mover_layout
unit-opt = $(if $(filter $(1),$(UNIT_LONG_RUNS) $(MUTANT_TESTS)),-O1,-O0)

# Verilate the list benches without gate optimization
# Verilator's gate pass takes over 200 of the 225 seconds these benches spend in Verilator, and
# the model it leaves runs no faster than the one without it.
UNIT_NO_GATE := \
	tb_mbo_prp_walk_list \
	tb_mbo_prp_walk_list_layout
unit-gate = $(if $(filter $(1),$(UNIT_NO_GATE)),-fno-gate)

.PHONY: all lint elab test model clean $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: lint elab test

# Lint each shipped build with Verilator and slang
lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint: verilator $*"
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -F $(call RTL_LIST,$*) -F $(MODEL_LIST) --top-module mbo_nvme_$*
	@echo "lint: slang $*"
	$(SLANG) --quiet -F $(call RTL_LIST,$*) -F $(MODEL_LIST) --top mbo_nvme_$*

# Elaborate each build in Yosys and fail on latches, loops and bad drivers
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	@echo "elab: yosys $*"
	TMPDIR=/tmp MBO_BUILD=$* MBO_ROOT=$(ROOT) $(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log -c syn/elab.tcl
	@echo "elab: $* clean"

# Unit and top-level test fragments
UNIT_TESTS :=
TOP_TESTS :=
TOP_TESTS_RANDINIT :=
TOP_TESTS_SRIOV :=
TOP_TESTS_KNOBS :=
TOP_TESTS_KNOBS_SRIOV :=
-include dv/unit/common/Makefile.inc
-include $(wildcard dv/unit/*/unit.mk)
-include dv/tb/tb.mk
-include dv/tests/tests.mk
-include model/model.mk
-include syn/syn.mk
-include syn/pnr.mk
-include dv/gl/gl.mk
-include dv/formal/formal.mk
-include dv/mutants/mutants.mk
-include dv/cdg/cdg.mk

# Compile the benches that carry planted faults one model file at a time
# Verilator otherwise joins the model files into one per build job, so a planted fault, which
# changes one or two of them, would recompile the whole bench. Ungrouped, the compiler cache
# serves every other file from the suite's build.
unit-groups = $(if $(filter $(1),$(MUTANT_TESTS)),--output-groups 0)

# Compile the files of timed initial blocks in an ungrouped bench as slow code, at -O0
# Verilator inlines every task of a bench sequence at each call, so these coroutines make up most
# of the C++ of the list and write mover benches (84 of 88 MB in the list bench) and most of their
# compile time at -O1. The model's evaluation, where a run spends most of its time, stays at -O1.
# A grouped bench is left alone, because its group files mix the sequence with the model.
unit-sequence-mk = $(1)/V$($(2)_TOP)_sequence.mk
unit-sequence = python3 $(ROOT)/dv/unit/common/sequence_opt.py $(1) V$($(2)_TOP) \
	> $(call unit-sequence-mk,$(1),$(2)) &&

# Write the paths of SOURCE_ROOT into the generated C++ of a unit bench
# A planted fault is built in a copy of the tree, and Verilator puts the absolute path of every
# source into the messages and cover points of the code it writes. With the original paths put
# back, each file the fault leaves alone is the suite's file byte for byte, so ccache serves it.
SOURCE_ROOT ?= $(ROOT)
unit-paths = $(if $(filter-out $(ROOT),$(SOURCE_ROOT)),sed -i 's|$(ROOT)/|$(SOURCE_ROOT)/|g' \
	$(1)/*.cpp $(1)/*.h &&)

# Verilate a unit bench, then compile it as --binary would
define unit_rule
$(BUILD_DIR)/unit/$(1)/V$$($(1)_TOP): $$($(1)_SRCS)
	@mkdir -p $(BUILD_DIR)/unit/$(1)
	( $(VERILATOR) --main --exe $(sim-verilate-flags) $(COV_FLAGS) $(call unit-groups,$(1)) \
		$(call unit-gate,$(1)) \
		-I$(ROOT) --top-module $$($(1)_TOP) \
		-Mdir $(BUILD_DIR)/unit/$(1) \
		-o V$$($(1)_TOP) $$($(1)_SRCS) && \
		$(call unit-paths,$(BUILD_DIR)/unit/$(1)) \
		$(call unit-sequence,$(BUILD_DIR)/unit/$(1),$(1)) \
		make -C $(BUILD_DIR)/unit/$(1) -f V$$($(1)_TOP).mk \
		-f $(call unit-sequence-mk,$(BUILD_DIR)/unit/$(1),$(1)) -j $(JOBS) \
		$(call sim-make-flags,$(call unit-opt,$(1))) ) > $(BUILD_DIR)/unit/$(1)/build.log 2>&1 || \
		(tail -n 30 $(BUILD_DIR)/unit/$(1)/build.log; exit 1)
endef
$(foreach t,$(UNIT_TESTS),$(eval $(call unit_rule,$(t))))

UNIT_BINS := $(foreach t,$(UNIT_TESTS),$(BUILD_DIR)/unit/$(t)/V$($(t)_TOP))

# Assemble the suite: one line per test, name then command
# A unit bench that sets <bench>_CASES gives one entry per case, each run with +CASE=<case>.
$(BUILD_DIR)/test_list.txt: FORCE
	@mkdir -p $(BUILD_DIR) $(if $(filter 1,$(COVERAGE)),$(COV_DIR))
	@: > $@
	@$(foreach t,$(UNIT_TESTS),$(if $($(t)_CASES),$(foreach c,$($(t)_CASES),echo "unit_$(t)_$(c) $(BUILD_DIR)/unit/$(t)/V$($(t)_TOP) +SEED=1 +CASE=$(c)$(call cov-arg,unit_$(t)_$(c))" >> $@;),echo "unit_$(t) $(BUILD_DIR)/unit/$(t)/V$($(t)_TOP) +SEED=1$(call cov-arg,unit_$(t))" >> $@;))
	@$(foreach t,$(TOP_TESTS),echo "top_$(subst @,_s,$(t)) $(if $(call tb-fast,$(t)),$(TB_PF_FAST_BIN),$(TB_PF_BIN)) +TEST=$(word 1,$(subst @, ,$(t))) +SEED=$(word 2,$(subst @, ,$(t)) 1)$(if $(call tb-fast,$(t)),,$(call cov-arg,top_$(subst @,_s,$(t))))" >> $@;)
	@$(foreach t,$(TOP_TESTS_SRIOV),echo "sriov_$(subst @,_s,$(t)) $(TB_SRIOV_BIN) +TEST=$(word 1,$(subst @, ,$(t))) +SEED=$(word 2,$(subst @, ,$(t)) 1)$(call cov-arg,sriov_$(subst @,_s,$(t)))" >> $@;)
	@$(foreach t,$(TOP_TESTS_RANDINIT),echo "randinit_$(subst @,_s,$(t)) $(TB_PF_BIN) +TEST=$(word 1,$(subst @, ,$(t))) +SEED=$(word 2,$(subst @, ,$(t)) 1) +verilator+rand+reset+2 +verilator+seed+$(word 2,$(subst @, ,$(t)) 1)$(call cov-arg,randinit_$(subst @,_s,$(t)))" >> $@;)
	@$(foreach t,$(TOP_TESTS_KNOBS),echo "top_knobs_$(subst @,_s,$(t)) $(TB_PF_BIN) +TEST=knobs +SEED=$(word 2,$(subst @, ,$(t)) 1) +KNOBS=$(ROOT)/dv/tests/cases/$(word 1,$(subst @, ,$(t))).knobs$(call cov-arg,top_knobs_$(subst @,_s,$(t)))" >> $@;)
	@$(foreach t,$(TOP_TESTS_KNOBS_SRIOV),echo "sriov_knobs_$(subst @,_s,$(t)) $(TB_SRIOV_BIN) +TEST=knobs +SEED=$(word 2,$(subst @, ,$(t)) 1) +KNOBS=$(ROOT)/dv/tests/cases/$(word 1,$(subst @, ,$(t))).knobs$(call cov-arg,sriov_knobs_$(subst @,_s,$(t)))" >> $@;)

FORCE:

# Start the testbench builds, the longest, ahead of the unit benches, which then fill the cores
# while a testbench build compiles its last file.
test-bins: $(TB_SRIOV_BIN) $(TB_PF_BIN) $(TB_PF_FAST_BIN) $(UNIT_BINS)

test: test-bins $(BUILD_DIR)/test_list.txt
	@echo "test: running $$(wc -l < $(BUILD_DIR)/test_list.txt) tests"
	@rm -rf $(COV_DIR) && mkdir -p $(COV_DIR)
	dv/run_tests.sh $(BUILD_DIR)/test_list.txt dv/tests/known_issues.txt $(BUILD_DIR)/logs

# Merge and report the coverage data of the last make test
.PHONY: coverage
coverage:
	@command -v python3 >/dev/null || { echo "coverage: FAIL python3 not found"; exit 1; }
	@command -v verilator_coverage >/dev/null || { echo "coverage: FAIL verilator_coverage not found"; exit 1; }
	@test -r $(BUILD_DIR)/test_list.txt || { echo "coverage: FAIL no test list, run make test first"; exit 1; }
	@grep -v 'coverage+file' $(BUILD_DIR)/test_list.txt | awk '{print "coverage: " $$1 " runs without instrumentation and is not in the figure"}'
	@grep 'coverage+file' $(BUILD_DIR)/test_list.txt > $(BUILD_DIR)/cov_list.txt || \
		{ echo "coverage: FAIL no instrumented test in the list"; exit 1; }
	python3 dv/coverage/cov_report.py --root $(ROOT) --list $(BUILD_DIR)/cov_list.txt \
		--known dv/tests/known_issues.txt --cov-dir $(COV_DIR) --exclusions dv/coverage/exclusions.txt \
		--covers dv/coverage --merged $(BUILD_DIR)/cov_merged.dat --annotate $(BUILD_DIR)/cov_annotate

clean:
	rm -rf $(BUILD_DIR)
