# Top-level testbench build and run

BUILD_DIR ?= build
TB_ROOT ?= $(CURDIR)
VERILATOR ?= verilator
TB_SEED ?= 1
TB_RUN_ARGS ?=

TB_PF_DIR := $(BUILD_DIR)/tb_pf
TB_PF_BIN := $(TB_PF_DIR)/Vtb_top
TB_SRIOV_DIR := $(BUILD_DIR)/tb_sriov
TB_SRIOV_BIN := $(TB_SRIOV_DIR)/Vtb_top
TB_SELFTEST_DIR := $(BUILD_DIR)/tb_selftest
TB_SELFTEST_BIN := $(TB_SELFTEST_DIR)/Vtb_top

# Optional inputs written by other owners
# The RAM macro models are found through -y while their file list does not exist yet.
TB_ASAP7_F := $(wildcard $(TB_ROOT)/rtl/common/asap7/asap7_models.f)
TB_SVA := $(sort $(wildcard $(TB_ROOT)/dv/sva/*.sv))
TB_TEST_SV := $(sort $(wildcard $(TB_ROOT)/dv/tests/*.sv))
TB_HAVE_TESTS := $(shell grep -ls 'class *mbo_tests\b' $(TB_ROOT)/dv/tests/*.sv* 2>/dev/null)
TB_JOBS ?= $(or $(JOBS),4)

# Line, branch and cover-point instrumentation (COVERAGE=0 leaves it out)
COVERAGE ?= 1
TB_COV_ON := $(filter 1,$(COVERAGE))
TB_COV_FLAGS := $(if $(TB_COV_ON),--coverage-line --coverage-user $(TB_ROOT)/dv/coverage/cov_waivers.vlt)
TB_COV_FILES := $(if $(TB_COV_ON),$(sort $(wildcard $(TB_ROOT)/dv/coverage/*.sv)))

-include $(TB_ROOT)/dv/tests/tests.mk
TB_TESTS := smoke $(TOP_TESTS)

# C++ optimization and grouping of the generated files
# -O1 compiles the generated code in about half the time of -O2. The group count is fixed
# because Verilator otherwise makes one group per build job, and on two cores a single group
# then took 13 minutes and 2.3 GB to compile.
TB_OPT_FAST ?= -O1
TB_OPT_SLOW ?= -O0
TB_OPT_GLOBAL ?= -O1
TB_OUTPUT_GROUPS ?= 16
TB_CXX_FLAGS := -MAKEFLAGS "OPT_FAST=$(TB_OPT_FAST) OPT_SLOW=$(TB_OPT_SLOW) OPT_GLOBAL=$(TB_OPT_GLOBAL)" \
	$(if $(TB_OUTPUT_GROUPS),--output-groups $(TB_OUTPUT_GROUPS))

TB_VFLAGS_BASE := --binary --timing --assert -Wall -j $(TB_JOBS) \
	--x-assign unique --x-initial unique \
	--top-module tb_top -o Vtb_top --timescale 1ps/1ps \
	$(TB_CXX_FLAGS) \
	$(if $(TB_HAVE_TESTS),+define+MBO_HAVE_TESTS) +define+MBO_PERF_PROBE \
	-I$(TB_ROOT)/dv/env -I$(TB_ROOT)/dv/tests -I$(TB_ROOT)/dv/model -I$(TB_ROOT)/dv/tb \
	-y $(TB_ROOT)/rtl/common -y $(TB_ROOT)/rtl/common/asap7 \
	$(TB_ROOT)/dv/tb/tb_waivers.vlt
TB_VFLAGS := $(TB_VFLAGS_BASE) $(TB_COV_FLAGS)

TB_ENV_FILES := $(TB_ROOT)/dv/env/mbo_tb_pkg.sv $(TB_TEST_SV) \
	$(TB_ROOT)/dv/tb/mbo_tb_if.sv $(TB_ROOT)/dv/tb/tb_top.sv $(TB_ROOT)/dv/tb/mbo_tb_dpi.cpp
TB_PROBE_FILES := $(TB_ROOT)/dv/tb/mbo_perf_probe.sv
TB_BASE_FILES := $(if $(TB_ASAP7_F),-F $(TB_ASAP7_F)) $(TB_SVA) $(TB_ENV_FILES) $(TB_PROBE_FILES)
TB_COMMON_FILES := $(TB_BASE_FILES) $(TB_COV_FILES)

# Long target tests run from a PF build without coverage instrumentation, which about halves
# their run time. The rest of the suite reaches every line, branch and cover point they reach.
TB_FAST_TESTS := list_read_bw list_read_bw_offset list_read_bw_interleave perf_rand_read \
	coal_load arb_wrr_shares arb_rr_bound disable_list_leak
TB_PF_FAST_DIR := $(if $(TB_COV_ON),$(BUILD_DIR)/tb_pf_fast,$(TB_PF_DIR))
TB_PF_FAST_BIN := $(TB_PF_FAST_DIR)/Vtb_top
tb-fast = $(filter $(word 1,$(subst @, ,$(1))),$(TB_FAST_TESTS))

TB_DEPS := $(shell find $(TB_ROOT)/rtl $(TB_ROOT)/dv/env $(TB_ROOT)/dv/tb $(TB_ROOT)/dv/sva \
	$(TB_ROOT)/dv/tests $(TB_ROOT)/dv/model $(TB_ROOT)/dv/coverage -type f \
	\( -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.vlt' -o -name '*.cpp' \
	-o -name '*.mk' \) 2>/dev/null)

$(TB_PF_BIN): $(TB_DEPS)
	@mkdir -p $(TB_PF_DIR)
	$(VERILATOR) $(TB_VFLAGS) -Mdir $(TB_PF_DIR) \
		-F $(TB_ROOT)/rtl/top/mbo_nvme_pf.f $(TB_COMMON_FILES)

$(TB_SRIOV_BIN): $(TB_DEPS)
	@mkdir -p $(TB_SRIOV_DIR)
	$(VERILATOR) $(TB_VFLAGS) +define+MBO_SRIOV -Mdir $(TB_SRIOV_DIR) \
		-F $(TB_ROOT)/rtl/top/mbo_nvme_sriov.f $(TB_COMMON_FILES)

ifneq ($(TB_COV_ON),)
$(TB_PF_FAST_BIN): $(TB_DEPS)
	@mkdir -p $(TB_PF_FAST_DIR)
	$(VERILATOR) $(TB_VFLAGS_BASE) -Mdir $(TB_PF_FAST_DIR) \
		-F $(TB_ROOT)/rtl/top/mbo_nvme_pf.f $(TB_BASE_FILES)
endif

# The self-test build has no DUT and checks the models against each other
$(TB_SELFTEST_BIN): $(TB_DEPS)
	@mkdir -p $(TB_SELFTEST_DIR)
	$(VERILATOR) $(TB_VFLAGS) +define+MBO_TB_NO_DUT -Mdir $(TB_SELFTEST_DIR) \
		$(TB_ROOT)/rtl/common/mbo_pkg.sv $(TB_ENV_FILES)

.PHONY: tb-pf tb-pf-fast tb-sriov tb-selftest tb-tests tb-test-%

tb-pf: $(TB_PF_BIN)

tb-pf-fast: $(TB_PF_FAST_BIN)

tb-sriov: $(TB_SRIOV_BIN)

tb-selftest: $(TB_SELFTEST_BIN)
	$(TB_SELFTEST_BIN) +TEST=env_selftest +SEED=$(TB_SEED) $(TB_RUN_ARGS)

# Command for one run: $(call run-test,<name>,<seed>,<extra plusargs>)
# Set TB_RAND_INIT=1 to start the DUT flops from random values drawn from the seed,
# TB_SRIOV=1 to run the SR-IOV build, and TB_FAST=1 to run the PF build without coverage.
TB_RAND_INIT ?= 0
TB_SRIOV ?= 0
TB_FAST ?= 0
TB_RUN_BIN := $(if $(filter 1,$(TB_SRIOV)),$(TB_SRIOV_BIN),$(if $(filter 1,$(TB_FAST)),$(TB_PF_FAST_BIN),$(TB_PF_BIN)))
TB_RUN_COV := $(if $(filter 1,$(TB_FAST)),,$(TB_COV_ON))
run-test = $(TB_RUN_BIN) +TEST=$(1) +SEED=$(or $(2),$(TB_SEED)) \
	$(if $(filter 1,$(TB_RAND_INIT)),+verilator+rand+reset+2 +verilator+seed+$(or $(2),$(TB_SEED))) \
	$(3) $(TB_RUN_ARGS) $(if $(TB_RUN_COV),+verilator+coverage+file+$(BUILD_DIR)/cov/tb-test-$(1).dat)

tb-test-%: $(TB_RUN_BIN)
	@mkdir -p $(BUILD_DIR)/cov
	$(call run-test,$*,$(TB_SEED))

tb-tests: $(TB_RUN_BIN)
	@mkdir -p $(BUILD_DIR)/cov
	@set -e; for test in $(TB_TESTS); do \
		echo "== $$test seed $(TB_SEED)"; \
		$(call run-test,$$test,$(TB_SEED)); \
	done
