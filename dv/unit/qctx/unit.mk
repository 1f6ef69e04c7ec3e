# Queue context store unit testbench

UNIT_TESTS += qctx
qctx_SRCS = rtl/common/mbo_pkg.sv rtl/qctx/mbo_qctx_pkg.sv rtl/common/mbo_fifo.sv \
	rtl/common/mbo_ram_1r1w.sv rtl/common/mbo_ram_1r1w_macro.sv \
	$(wildcard rtl/common/asap7/fakeregfile_*.sv) \
	rtl/qctx/mbo_qctx_bypass.sv rtl/qctx/mbo_qctx_sq_flight.sv rtl/qctx/mbo_qctx_sq.sv \
	rtl/qctx/mbo_qctx_cq.sv \
	rtl/qctx/mbo_qctx.sv \
	dv/sva/mbo_vr_sva.sv dv/sva/mbo_qctx_sva.sv dv/sva/mbo_qctx_bind.sv \
	dv/unit/qctx/tb_mbo_qctx_case.sv dv/unit/qctx/tb_mbo_qctx.sv
qctx_TOP = tb_mbo_qctx

# Rebuild when a shared bench include changes
# The benches name these files by their path from the repository root, where Verilator runs.
$(BUILD_DIR)/unit/qctx/V$(qctx_TOP): \
	dv/unit/common/tb_mbo_case_pair_run.svh \
	dv/unit/common/tb_mbo_qctx_cpl_wires.svh \
	dv/unit/common/tb_mbo_qctx_dut.svh

# Submission arbiter unit testbench
UNIT_TESTS += sq_arb
sq_arb_SRCS = rtl/common/mbo_pkg.sv rtl/common/mbo_fifo.sv rtl/common/mbo_rr_arb.sv \
	rtl/sq_arb/mbo_sq_arb_fn.sv rtl/sq_arb/mbo_sq_arb_class.sv \
	rtl/sq_arb/mbo_sq_arb_claim.sv rtl/sq_arb/mbo_sq_arb.sv \
	dv/sva/mbo_vr_sva.sv dv/sva/mbo_sq_arb_sva.sv dv/sva/mbo_sq_arb_bind.sv \
	dv/unit/qctx/tb_mbo_sq_arb_case.sv dv/unit/qctx/tb_mbo_sq_arb.sv
sq_arb_TOP = tb_mbo_sq_arb
$(BUILD_DIR)/unit/sq_arb/V$(sq_arb_TOP): dv/unit/common/tb_mbo_case_pair_run.svh
