# PRP walker unit test

PRP_WALK_UNIT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PRP_WALK_ROOT := $(abspath $(PRP_WALK_UNIT_DIR)/../../..)

UNIT_TESTS += tb_mbo_prp_walk

tb_mbo_prp_walk_TOP := tb_mbo_prp_walk
tb_mbo_prp_walk_SRCS := \
	$(PRP_WALK_ROOT)/rtl/common/mbo_pkg.sv \
	$(sort $(wildcard $(PRP_WALK_ROOT)/rtl/common/asap7/*.sv)) \
	$(PRP_WALK_ROOT)/rtl/common/mbo_ram_sp_macro.sv \
	$(PRP_WALK_ROOT)/rtl/common/mbo_ram_sp.sv \
	$(PRP_WALK_ROOT)/rtl/common/mbo_ram_1r1w_macro.sv \
	$(PRP_WALK_ROOT)/rtl/common/mbo_ram_1r1w.sv \
	$(PRP_WALK_ROOT)/rtl/common/mbo_fifo.sv \
	$(PRP_WALK_ROOT)/rtl/common/mbo_rr_arb.sv \
	$(PRP_WALK_ROOT)/rtl/prp_walk/mbo_prp_walk_pkg.sv \
	$(PRP_WALK_ROOT)/rtl/prp_walk/mbo_prp_list_issue.sv \
	$(PRP_WALK_ROOT)/rtl/prp_walk/mbo_prp_list_read.sv \
	$(PRP_WALK_ROOT)/rtl/prp_walk/mbo_prp_list.sv \
	$(PRP_WALK_ROOT)/rtl/prp_walk/mbo_prp_walk_queue.sv \
	$(PRP_WALK_ROOT)/rtl/prp_walk/mbo_prp_walk_sweep.sv \
	$(PRP_WALK_ROOT)/rtl/prp_walk/mbo_prp_walk.sv \
	$(PRP_WALK_ROOT)/dv/sva/mbo_vr_sva.sv \
	$(PRP_WALK_ROOT)/dv/sva/mbo_prp_walk_sva.sv \
	$(PRP_WALK_ROOT)/dv/sva/mbo_prp_list_sva.sv \
	$(PRP_WALK_ROOT)/dv/sva/mbo_prp_list_issue_sva.sv \
	$(PRP_WALK_ROOT)/dv/sva/mbo_prp_list_read_sva.sv \
	$(PRP_WALK_ROOT)/dv/sva/mbo_prp_walk_bind.sv \
	$(PRP_WALK_UNIT_DIR)/tb_mbo_prp_walk.sv

UNIT_TESTS += tb_mbo_prp_walk_list

tb_mbo_prp_walk_list_TOP := tb_mbo_prp_walk_list
tb_mbo_prp_walk_list_SRCS := \
	$(filter-out %/tb_mbo_prp_walk.sv,$(tb_mbo_prp_walk_SRCS)) \
	$(PRP_WALK_UNIT_DIR)/tb_mbo_prp_walk_list.sv

# The same benches at the reduced size of the unit's layout
UNIT_TESTS += tb_mbo_prp_walk_layout

tb_mbo_prp_walk_layout_TOP := tb_mbo_prp_walk_layout
tb_mbo_prp_walk_layout_SRCS := \
	$(tb_mbo_prp_walk_SRCS) \
	$(PRP_WALK_UNIT_DIR)/tb_mbo_prp_walk_layout.sv

UNIT_TESTS += tb_mbo_prp_walk_list_layout

tb_mbo_prp_walk_list_layout_TOP := tb_mbo_prp_walk_list_layout
tb_mbo_prp_walk_list_layout_SRCS := \
	$(tb_mbo_prp_walk_list_SRCS) \
	$(PRP_WALK_UNIT_DIR)/tb_mbo_prp_walk_list_layout.sv

# Rebuild every walker bench when the include they share changes
# Verilator finds the include by its path from the repository root, where make runs.
PRP_WALK_BENCHES := tb_mbo_prp_walk tb_mbo_prp_walk_list tb_mbo_prp_walk_layout \
	tb_mbo_prp_walk_list_layout
$(foreach bench,$(PRP_WALK_BENCHES),$(BUILD_DIR)/unit/$(bench)/V$(bench)): \
	$(PRP_WALK_UNIT_DIR)/tb_mbo_prp_walk_dut.svh
