# Write mover and completion engine bench

CPL_UNIT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
CPL_ROOT := $(abspath $(CPL_UNIT_DIR)/../../..)

# Engine sources and checkers of both engine benches
CPL_RTL_SRCS := $(addprefix $(CPL_ROOT)/rtl/cpl/, \
	mbo_cpl_pkg.sv \
	mbo_cpl_close.sv \
	mbo_cpl_head.sv \
	mbo_cpl_derr.sv \
	mbo_cpl_retire.sv \
	mbo_cpl_cq_list.sv \
	mbo_cpl_cq_pick.sv \
	mbo_cpl_cq_ids.sv \
	mbo_cpl_cq.sv \
	mbo_cpl.sv)
CPL_SVA_SRCS := \
	$(CPL_ROOT)/dv/sva/mbo_cpl_sva.sv \
	$(CPL_ROOT)/dv/sva/mbo_cpl_park_sva.sv \
	$(CPL_ROOT)/dv/sva/mbo_cpl_bind.sv \
	$(CPL_ROOT)/dv/unit/common/tb_mbo_delay_pkg.sv

UNIT_TESTS += tb_mbo_cpl_wr
tb_mbo_cpl_wr_SRCS := \
	$(CPL_ROOT)/rtl/common/mbo_pkg.sv \
	$(sort $(wildcard $(CPL_ROOT)/rtl/common/asap7/*.sv)) \
	$(CPL_ROOT)/rtl/common/mbo_ram_sp_macro.sv \
	$(CPL_ROOT)/rtl/common/mbo_ram_sp.sv \
	$(CPL_ROOT)/rtl/common/mbo_ram_1r1w_macro.sv \
	$(CPL_ROOT)/rtl/common/mbo_ram_1r1w.sv \
	$(CPL_ROOT)/rtl/common/mbo_fifo.sv \
	$(CPL_ROOT)/rtl/common/mbo_skid.sv \
	$(CPL_ROOT)/rtl/common/mbo_err_merge.sv \
	$(CPL_ROOT)/rtl/common/mbo_rr_arb.sv \
	$(CPL_ROOT)/rtl/wr_mover/mbo_wr_pkg.sv \
	$(CPL_ROOT)/rtl/wr_mover/mbo_wr_ctx.sv \
	$(CPL_ROOT)/rtl/wr_mover/mbo_wr_req.sv \
	$(CPL_ROOT)/rtl/wr_mover/mbo_wr_resp.sv \
	$(CPL_ROOT)/rtl/wr_mover/mbo_wr_align.sv \
	$(CPL_ROOT)/rtl/wr_mover/mbo_wr_drain.sv \
	$(CPL_ROOT)/rtl/wr_mover/mbo_wr_mover.sv \
	$(CPL_RTL_SRCS) \
	$(CPL_ROOT)/dv/sva/mbo_vr_sva.sv \
	$(CPL_ROOT)/dv/sva/mbo_fifo_sva.sv \
	$(CPL_ROOT)/dv/sva/mbo_skid_sva.sv \
	$(CPL_ROOT)/dv/sva/mbo_err_merge_sva.sv \
	$(CPL_ROOT)/dv/sva/mbo_common_bind.sv \
	$(CPL_ROOT)/dv/sva/mbo_wr_mover_sva.sv \
	$(CPL_ROOT)/dv/sva/mbo_wr_req_sva.sv \
	$(CPL_ROOT)/dv/sva/mbo_wr_mover_bind.sv \
	$(CPL_SVA_SRCS) \
	$(CPL_UNIT_DIR)/tb_mbo_cpl_wr.sv
tb_mbo_cpl_wr_TOP := tb_mbo_cpl_wr

# Same bench with the engine at the queue and tag counts of its layout run
UNIT_TESTS += tb_mbo_cpl_wr_layout
tb_mbo_cpl_wr_layout_SRCS := $(tb_mbo_cpl_wr_SRCS) $(CPL_UNIT_DIR)/tb_mbo_cpl_wr_layout.sv
tb_mbo_cpl_wr_layout_TOP := tb_mbo_cpl_wr_layout

# Completion engine against the real queue context store
UNIT_TESTS += tb_mbo_cpl_park
tb_mbo_cpl_park_SRCS := \
	$(CPL_ROOT)/rtl/common/mbo_pkg.sv \
	$(CPL_ROOT)/rtl/qctx/mbo_qctx_pkg.sv \
	$(sort $(wildcard $(CPL_ROOT)/rtl/common/asap7/*.sv)) \
	$(CPL_ROOT)/rtl/common/mbo_ram_1r1w_macro.sv \
	$(CPL_ROOT)/rtl/common/mbo_ram_1r1w.sv \
	$(CPL_ROOT)/rtl/common/mbo_fifo.sv \
	$(CPL_ROOT)/rtl/common/mbo_skid.sv \
	$(CPL_ROOT)/rtl/common/mbo_rr_arb.sv \
	$(CPL_ROOT)/rtl/qctx/mbo_qctx_bypass.sv \
	$(CPL_ROOT)/rtl/qctx/mbo_qctx_sq_flight.sv \
	$(CPL_ROOT)/rtl/qctx/mbo_qctx_sq.sv \
	$(CPL_ROOT)/rtl/qctx/mbo_qctx_cq.sv \
	$(CPL_ROOT)/rtl/qctx/mbo_qctx.sv \
	$(CPL_RTL_SRCS) \
	$(CPL_ROOT)/dv/sva/mbo_vr_sva.sv \
	$(CPL_ROOT)/dv/sva/mbo_fifo_sva.sv \
	$(CPL_ROOT)/dv/sva/mbo_skid_sva.sv \
	$(CPL_ROOT)/dv/sva/mbo_qctx_sva.sv \
	$(CPL_ROOT)/dv/sva/mbo_qctx_bind.sv \
	$(CPL_SVA_SRCS) \
	$(CPL_UNIT_DIR)/tb_mbo_cpl_park.sv
tb_mbo_cpl_park_TOP := tb_mbo_cpl_park

# RAM shapes of the completion engine with the registered write port
UNIT_TESTS += tb_mbo_cpl_ram
tb_mbo_cpl_ram_SRCS := \
	$(CPL_ROOT)/rtl/common/mbo_pkg.sv \
	$(sort $(wildcard $(CPL_ROOT)/rtl/common/asap7/*.sv)) \
	$(CPL_ROOT)/rtl/common/mbo_ram_1r1w_macro.sv \
	$(CPL_ROOT)/rtl/common/mbo_ram_1r1w.sv \
	$(CPL_UNIT_DIR)/tb_mbo_cpl_ram_case.sv \
	$(CPL_UNIT_DIR)/tb_mbo_cpl_ram.sv
tb_mbo_cpl_ram_TOP := tb_mbo_cpl_ram

# Rebuild when a shared bench include changes
# The benches name these files by their path from the repository root, where Verilator runs.
CPL_INCLUDES := $(addprefix $(CPL_ROOT)/dv/unit/common/, \
	tb_mbo_qctx_cpl_wires.svh \
	tb_mbo_clock.svh \
	tb_mbo_wr_cpl_wires.svh \
	tb_mbo_cpl_dut.svh)
$(BUILD_DIR)/unit/tb_mbo_cpl_wr/V$(tb_mbo_cpl_wr_TOP): $(CPL_INCLUDES) \
	$(CPL_ROOT)/dv/unit/common/tb_mbo_wr_mover_dut.svh
$(BUILD_DIR)/unit/tb_mbo_cpl_wr_layout/V$(tb_mbo_cpl_wr_layout_TOP): $(CPL_INCLUDES) \
	$(CPL_ROOT)/dv/unit/common/tb_mbo_wr_mover_dut.svh
$(BUILD_DIR)/unit/tb_mbo_cpl_park/V$(tb_mbo_cpl_park_TOP): $(CPL_INCLUDES) \
	$(CPL_ROOT)/dv/unit/common/tb_mbo_qctx_dut.svh
$(BUILD_DIR)/unit/tb_mbo_cpl_ram/V$(tb_mbo_cpl_ram_TOP): \
	$(CPL_ROOT)/dv/unit/common/tb_mbo_ram_case_stim.svh
