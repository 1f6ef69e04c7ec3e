# Host write mover unit test

WR_MOVER_UNIT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
WR_MOVER_ROOT := $(abspath $(WR_MOVER_UNIT_DIR)/../../..)

UNIT_TESTS += tb_mbo_wr_mover tb_mbo_wr_mover_layout tb_mbo_wr_mover_hold

tb_mbo_wr_mover_TOP := tb_mbo_wr_mover
tb_mbo_wr_mover_SRCS := \
	$(WR_MOVER_ROOT)/rtl/common/mbo_pkg.sv \
	$(sort $(wildcard $(WR_MOVER_ROOT)/rtl/common/asap7/*.sv)) \
	$(WR_MOVER_ROOT)/rtl/common/mbo_ram_1r1w_macro.sv \
	$(WR_MOVER_ROOT)/rtl/common/mbo_ram_1r1w.sv \
	$(WR_MOVER_ROOT)/rtl/common/mbo_fifo.sv \
	$(WR_MOVER_ROOT)/rtl/common/mbo_skid.sv \
	$(WR_MOVER_ROOT)/rtl/common/mbo_rr_arb.sv \
	$(WR_MOVER_ROOT)/rtl/wr_mover/mbo_wr_pkg.sv \
	$(WR_MOVER_ROOT)/rtl/wr_mover/mbo_wr_ctx.sv \
	$(WR_MOVER_ROOT)/rtl/wr_mover/mbo_wr_req.sv \
	$(WR_MOVER_ROOT)/rtl/wr_mover/mbo_wr_resp.sv \
	$(WR_MOVER_ROOT)/rtl/wr_mover/mbo_wr_align.sv \
	$(WR_MOVER_ROOT)/rtl/wr_mover/mbo_wr_drain.sv \
	$(WR_MOVER_ROOT)/rtl/wr_mover/mbo_wr_mover.sv \
	$(WR_MOVER_ROOT)/dv/sva/mbo_vr_sva.sv \
	$(WR_MOVER_ROOT)/dv/sva/mbo_fifo_sva.sv \
	$(WR_MOVER_ROOT)/dv/sva/mbo_skid_sva.sv \
	$(WR_MOVER_ROOT)/dv/sva/mbo_err_merge_sva.sv \
	$(WR_MOVER_ROOT)/dv/sva/mbo_common_bind.sv \
	$(WR_MOVER_ROOT)/dv/sva/mbo_wr_mover_sva.sv \
	$(WR_MOVER_ROOT)/dv/sva/mbo_wr_req_sva.sv \
	$(WR_MOVER_ROOT)/dv/sva/mbo_wr_mover_bind.sv \
	$(WR_MOVER_ROOT)/dv/unit/common/tb_mbo_mover_pkg.sv \
	$(WR_MOVER_UNIT_DIR)/tb_mbo_wr_mover.sv

# Same bench at the context count of the layout run in the unit list
tb_mbo_wr_mover_layout_TOP := tb_mbo_wr_mover_layout
tb_mbo_wr_mover_layout_SRCS := $(tb_mbo_wr_mover_SRCS) $(WR_MOVER_UNIT_DIR)/tb_mbo_wr_mover_layout.sv

# Same bench running only the cases of the write mover's record hold, held parts and evictions
tb_mbo_wr_mover_hold_TOP := tb_mbo_wr_mover_hold
tb_mbo_wr_mover_hold_CASES := close_held_part drain_starve slow_tag record_mix closed_hold evict_rate
tb_mbo_wr_mover_hold_SRCS := $(tb_mbo_wr_mover_SRCS) $(WR_MOVER_UNIT_DIR)/tb_mbo_wr_mover_hold.sv

# Rebuild when a shared bench include changes
# The benches name these files by their path from the repository root, where Verilator runs.
WR_MOVER_INCLUDES := $(addprefix $(WR_MOVER_ROOT)/dv/unit/common/, \
	tb_mbo_wr_cpl_wires.svh \
	tb_mbo_wr_mover_dut.svh)
$(BUILD_DIR)/unit/tb_mbo_wr_mover/V$(tb_mbo_wr_mover_TOP): $(WR_MOVER_INCLUDES)
$(BUILD_DIR)/unit/tb_mbo_wr_mover_layout/V$(tb_mbo_wr_mover_layout_TOP): $(WR_MOVER_INCLUDES)
$(BUILD_DIR)/unit/tb_mbo_wr_mover_hold/V$(tb_mbo_wr_mover_hold_TOP): $(WR_MOVER_INCLUDES)
