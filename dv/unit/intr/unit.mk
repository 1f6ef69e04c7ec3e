# Host port and interrupt block benches

INTR_UNIT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
INTR_ROOT := $(abspath $(INTR_UNIT_DIR)/../../..)

INTR_COMMON_SRCS := \
	$(INTR_ROOT)/rtl/common/mbo_pkg.sv \
	$(sort $(wildcard $(INTR_ROOT)/rtl/common/asap7/*.sv)) \
	$(INTR_ROOT)/rtl/common/mbo_ram_sp_macro.sv \
	$(INTR_ROOT)/rtl/common/mbo_ram_sp.sv \
	$(INTR_ROOT)/rtl/common/mbo_ram_1r1w_macro.sv \
	$(INTR_ROOT)/rtl/common/mbo_ram_1r1w.sv \
	$(INTR_ROOT)/rtl/common/mbo_fifo.sv \
	$(INTR_ROOT)/rtl/common/mbo_skid.sv \
	$(INTR_ROOT)/rtl/common/mbo_rr_arb.sv \
	$(INTR_ROOT)/dv/sva/mbo_vr_sva.sv \
	$(INTR_ROOT)/dv/sva/mbo_fifo_sva.sv \
	$(INTR_ROOT)/dv/sva/mbo_skid_sva.sv \
	$(INTR_ROOT)/dv/sva/mbo_err_merge_sva.sv \
	$(INTR_ROOT)/rtl/common/mbo_err_merge.sv \
	$(INTR_ROOT)/dv/sva/mbo_common_bind.sv

INTR_HPORT_SRCS := \
	$(INTR_ROOT)/rtl/host_port/mbo_host_port_pkg.sv \
	$(INTR_ROOT)/rtl/host_port/mbo_host_port_ids.sv \
	$(INTR_ROOT)/rtl/host_port/mbo_host_port_grant.sv \
	$(INTR_ROOT)/rtl/common/mbo_fn_count.sv \
	$(INTR_ROOT)/rtl/host_port/mbo_host_port_addr.sv \
	$(INTR_ROOT)/rtl/host_port/mbo_host_port_rd.sv \
	$(INTR_ROOT)/rtl/host_port/mbo_host_port_wr.sv \
	$(INTR_ROOT)/rtl/host_port/mbo_host_port.sv \
	$(INTR_ROOT)/dv/sva/mbo_host_port_sva.sv \
	$(INTR_ROOT)/dv/sva/mbo_host_port_grant_sva.sv \
	$(INTR_ROOT)/dv/sva/mbo_host_port_addr_sva.sv \
	$(INTR_ROOT)/dv/sva/mbo_host_port_wr_sva.sv \
	$(INTR_ROOT)/dv/sva/mbo_fn_count_sva.sv \
	$(INTR_ROOT)/dv/sva/mbo_fn_count_bind.sv \
	$(INTR_ROOT)/dv/sva/mbo_host_port_bind.sv

UNIT_TESTS += tb_mbo_host_port
tb_mbo_host_port_SRCS := \
	$(INTR_COMMON_SRCS) \
	$(INTR_HPORT_SRCS) \
	$(INTR_UNIT_DIR)/tb_mbo_host_port_case.sv \
	$(INTR_ROOT)/dv/unit/common/tb_mbo_watchdog.sv \
	$(INTR_UNIT_DIR)/tb_mbo_case_pair.sv \
	$(INTR_UNIT_DIR)/tb_mbo_host_port.sv
tb_mbo_host_port_TOP := tb_mbo_host_port

INTR_SRCS := \
	$(INTR_ROOT)/rtl/intr/mbo_intr_pkg.sv \
	$(INTR_ROOT)/rtl/intr/mbo_intr_scan.sv \
	$(INTR_ROOT)/rtl/intr/mbo_intr_msg.sv \
	$(INTR_ROOT)/rtl/intr/mbo_intr_coalesce.sv \
	$(INTR_ROOT)/rtl/intr/mbo_intr.sv \
	$(INTR_ROOT)/dv/sva/mbo_intr_sva.sv \
	$(INTR_ROOT)/dv/sva/mbo_intr_bind.sv

UNIT_TESTS += tb_mbo_intr
tb_mbo_intr_SRCS := \
	$(INTR_COMMON_SRCS) \
	$(INTR_HPORT_SRCS) \
	$(INTR_SRCS) \
	$(INTR_UNIT_DIR)/tb_mbo_intr_case.sv \
	$(INTR_ROOT)/dv/unit/common/tb_mbo_watchdog.sv \
	$(INTR_UNIT_DIR)/tb_mbo_case_pair.sv \
	$(INTR_UNIT_DIR)/tb_mbo_intr.sv
tb_mbo_intr_TOP := tb_mbo_intr
