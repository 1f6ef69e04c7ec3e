# Submission fetcher unit test

SQ_FETCH_UNIT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
SQ_FETCH_ROOT := $(abspath $(SQ_FETCH_UNIT_DIR)/../../..)

UNIT_TESTS += tb_mbo_sq_fetch

tb_mbo_sq_fetch_TOP := tb_mbo_sq_fetch
tb_mbo_sq_fetch_SRCS := \
	$(SQ_FETCH_ROOT)/rtl/common/mbo_pkg.sv \
	$(sort $(wildcard $(SQ_FETCH_ROOT)/rtl/common/asap7/*.sv)) \
	$(SQ_FETCH_ROOT)/rtl/common/mbo_ram_sp_macro.sv \
	$(SQ_FETCH_ROOT)/rtl/common/mbo_ram_sp.sv \
	$(SQ_FETCH_ROOT)/rtl/common/mbo_fifo.sv \
	$(SQ_FETCH_ROOT)/rtl/sq_fetch/mbo_sq_fetch.sv \
	$(SQ_FETCH_ROOT)/dv/sva/mbo_vr_sva.sv \
	$(SQ_FETCH_ROOT)/dv/sva/mbo_fifo_sva.sv \
	$(SQ_FETCH_ROOT)/dv/sva/mbo_sq_fetch_sva.sv \
	$(SQ_FETCH_ROOT)/dv/sva/mbo_sq_fetch_bind.sv \
	$(SQ_FETCH_UNIT_DIR)/tb_mbo_sq_fetch.sv
