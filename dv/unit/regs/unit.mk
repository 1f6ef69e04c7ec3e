# Register block and controller tests, one binary per build
REGS_CTRL_SRCS := rtl/common/mbo_pkg.sv rtl/common/mbo_fifo.sv rtl/common/mbo_rr_arb.sv \
	rtl/common/mbo_ram_1r1w.sv rtl/common/mbo_ram_1r1w_macro.sv \
	rtl/common/asap7/fakeregfile_128x64.sv rtl/common/asap7/fakeregfile_32x46.sv \
	rtl/common/asap7/fakeregfile_64x64.sv \
	rtl/regs/mbo_regs_pkg.sv rtl/regs/mbo_regs_db.sv rtl/regs/mbo_regs_doorbell.sv \
	rtl/regs/mbo_regs_file.sv rtl/regs/mbo_regs_window.sv rtl/regs/mbo_regs.sv \
	rtl/ctrl/mbo_ctrl_pkg.sv \
	rtl/ctrl/mbo_ctrl_engine.sv rtl/ctrl/mbo_ctrl_fn.sv rtl/ctrl/mbo_ctrl_fwc.sv rtl/ctrl/mbo_ctrl.sv \
	dv/sva/mbo_vr_sva.sv dv/sva/mbo_fifo_sva.sv dv/sva/mbo_common_bind.sv \
	dv/sva/mbo_regs_sva.sv dv/sva/mbo_regs_db_sva.sv dv/sva/mbo_regs_bind.sv \
	dv/sva/mbo_ctrl_sva.sv dv/sva/mbo_ctrl_bind.sv \
	dv/unit/regs/tb_mbo_regs_ctrl_case.sv dv/unit/common/tb_mbo_watchdog.sv

UNIT_TESTS += tb_mbo_regs_ctrl
tb_mbo_regs_ctrl_TOP := tb_mbo_regs_ctrl
tb_mbo_regs_ctrl_SRCS := $(REGS_CTRL_SRCS) dv/unit/regs/tb_mbo_regs_ctrl.sv

UNIT_TESTS += tb_mbo_regs_ctrl_sriov
tb_mbo_regs_ctrl_sriov_TOP := tb_mbo_regs_ctrl_sriov
tb_mbo_regs_ctrl_sriov_SRCS := $(REGS_CTRL_SRCS) dv/unit/regs/tb_mbo_regs_ctrl_sriov.sv
