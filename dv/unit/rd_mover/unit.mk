# Host read mover unit test

RD_MOVER_UNIT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
RD_MOVER_ROOT := $(abspath $(RD_MOVER_UNIT_DIR)/../../..)

UNIT_TESTS += tb_mbo_rd_mover tb_mbo_rd_mover_layout

tb_mbo_rd_mover_TOP := tb_mbo_rd_mover
tb_mbo_rd_mover_SRCS := \
	$(RD_MOVER_ROOT)/rtl/common/mbo_pkg.sv \
	$(sort $(wildcard $(RD_MOVER_ROOT)/rtl/common/asap7/*.sv)) \
	$(RD_MOVER_ROOT)/rtl/common/mbo_ram_1r1w_macro.sv \
	$(RD_MOVER_ROOT)/rtl/common/mbo_ram_1r1w.sv \
	$(RD_MOVER_ROOT)/rtl/common/mbo_fifo.sv \
	$(RD_MOVER_ROOT)/rtl/rd_mover/mbo_rd_mover_pkg.sv \
	$(RD_MOVER_ROOT)/rtl/rd_mover/mbo_rd_mover_req.sv \
	$(RD_MOVER_ROOT)/rtl/rd_mover/mbo_rd_mover_ar.sv \
	$(RD_MOVER_ROOT)/rtl/rd_mover/mbo_rd_mover_slot.sv \
	$(RD_MOVER_ROOT)/rtl/rd_mover/mbo_rd_mover_drain.sv \
	$(RD_MOVER_ROOT)/rtl/rd_mover/mbo_rd_mover_out.sv \
	$(RD_MOVER_ROOT)/rtl/rd_mover/mbo_rd_mover.sv \
	$(RD_MOVER_ROOT)/dv/sva/mbo_vr_sva.sv \
	$(RD_MOVER_ROOT)/dv/sva/mbo_fifo_sva.sv \
	$(RD_MOVER_ROOT)/dv/sva/mbo_skid_sva.sv \
	$(RD_MOVER_ROOT)/dv/sva/mbo_err_merge_sva.sv \
	$(RD_MOVER_ROOT)/dv/sva/mbo_common_bind.sv \
	$(RD_MOVER_ROOT)/dv/sva/mbo_rd_mover_sva.sv \
	$(RD_MOVER_ROOT)/dv/sva/mbo_rd_mover_req_sva.sv \
	$(RD_MOVER_ROOT)/dv/sva/mbo_rd_mover_ar_sva.sv \
	$(RD_MOVER_ROOT)/dv/sva/mbo_rd_mover_slot_sva.sv \
	$(RD_MOVER_ROOT)/dv/sva/mbo_rd_mover_drain_sva.sv \
	$(RD_MOVER_ROOT)/dv/sva/mbo_rd_mover_out_sva.sv \
	$(RD_MOVER_ROOT)/dv/sva/mbo_rd_mover_bind.sv \
	$(RD_MOVER_ROOT)/dv/unit/common/tb_mbo_mover_pkg.sv \
	$(RD_MOVER_UNIT_DIR)/tb_mbo_rd_mover.sv

# Same bench at the tag count of the layout run in the unit list
tb_mbo_rd_mover_layout_TOP := tb_mbo_rd_mover_layout
tb_mbo_rd_mover_layout_SRCS := $(tb_mbo_rd_mover_SRCS) $(RD_MOVER_UNIT_DIR)/tb_mbo_rd_mover_layout.sv
