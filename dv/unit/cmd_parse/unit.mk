# Command parser unit tests

CMD_PARSE_UNIT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
CMD_PARSE_ROOT := $(abspath $(CMD_PARSE_UNIT_DIR)/../../..)

CMD_PARSE_SRCS := \
	$(CMD_PARSE_ROOT)/rtl/common/mbo_pkg.sv \
	$(sort $(wildcard $(CMD_PARSE_ROOT)/rtl/common/asap7/*.sv)) \
	$(CMD_PARSE_ROOT)/rtl/common/mbo_ram_1r1w_macro.sv \
	$(CMD_PARSE_ROOT)/rtl/common/mbo_ram_1r1w.sv \
	$(CMD_PARSE_ROOT)/rtl/common/mbo_fifo.sv \
	$(CMD_PARSE_ROOT)/rtl/common/mbo_skid.sv \
	$(CMD_PARSE_ROOT)/rtl/common/mbo_reg_slice.sv \
	$(CMD_PARSE_ROOT)/rtl/common/mbo_rr_arb.sv \
	$(CMD_PARSE_ROOT)/rtl/cmd_parse/mbo_cmd_parse_pkg.sv \
	$(CMD_PARSE_ROOT)/rtl/cmd_parse/mbo_cmd_parse_free_list.sv \
	$(CMD_PARSE_ROOT)/rtl/cmd_parse/mbo_cmd_parse_sweep.sv \
	$(CMD_PARSE_ROOT)/rtl/cmd_parse/mbo_cmd_parse_tags.sv \
	$(CMD_PARSE_ROOT)/rtl/cmd_parse/mbo_cmd_parse_queue.sv \
	$(CMD_PARSE_ROOT)/rtl/cmd_parse/mbo_cmd_parse_head.sv \
	$(CMD_PARSE_ROOT)/rtl/cmd_parse/mbo_cmd_parse_held.sv \
	$(CMD_PARSE_ROOT)/rtl/cmd_parse/mbo_cmd_parse_offer.sv \
	$(CMD_PARSE_ROOT)/rtl/cmd_parse/mbo_cmd_parse_dispatch.sv \
	$(CMD_PARSE_ROOT)/rtl/cmd_parse/mbo_cmd_parse.sv \
	$(CMD_PARSE_ROOT)/dv/sva/mbo_vr_sva.sv \
	$(CMD_PARSE_ROOT)/dv/sva/mbo_fifo_sva.sv \
	$(CMD_PARSE_ROOT)/dv/sva/mbo_skid_sva.sv \
	$(CMD_PARSE_ROOT)/dv/sva/mbo_common_bind.sv \
	$(CMD_PARSE_ROOT)/dv/sva/mbo_cmd_parse_sva.sv \
	$(CMD_PARSE_ROOT)/dv/sva/mbo_cmd_parse_queue_sva.sv \
	$(CMD_PARSE_ROOT)/dv/sva/mbo_cmd_parse_dispatch_sva.sv \
	$(CMD_PARSE_ROOT)/dv/sva/mbo_cmd_parse_bind.sv \
	$(CMD_PARSE_UNIT_DIR)/tb_mbo_cmd_parse.sv

UNIT_TESTS += tb_mbo_cmd_parse tb_mbo_cmd_parse_pf tb_mbo_cmd_parse_reduced

tb_mbo_cmd_parse_TOP := tb_mbo_cmd_parse
tb_mbo_cmd_parse_SRCS := $(CMD_PARSE_SRCS)

tb_mbo_cmd_parse_pf_TOP := tb_mbo_cmd_parse_pf
tb_mbo_cmd_parse_pf_SRCS := $(CMD_PARSE_SRCS) $(CMD_PARSE_UNIT_DIR)/tb_mbo_cmd_parse_pf.sv

tb_mbo_cmd_parse_reduced_TOP := tb_mbo_cmd_parse_reduced
tb_mbo_cmd_parse_reduced_SRCS := $(CMD_PARSE_SRCS) $(CMD_PARSE_UNIT_DIR)/tb_mbo_cmd_parse_reduced.sv
