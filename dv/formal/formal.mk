# Formal proofs and their harness simulations

FORMAL_SRC_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
FORMAL_ROOT := $(abspath $(FORMAL_SRC_DIR)/../..)
FORMAL_DIR = $(BUILD_DIR)/formal
FORMAL_PKG = $(FORMAL_DIR)/small/mbo_pkg.sv
FORMAL_IDS_PKG = $(FORMAL_DIR)/ids/mbo_pkg.sv
FORMAL_IDS_RAM = $(FORMAL_DIR)/ids/mbo_ram_sp.sv
# Each job's wall-clock limit, with room for a loaded or 2-core machine
FORMAL_TIMEOUT ?= 900
FORMAL_SIM_SEEDS ?= 1 2 3
SBY ?= sby

# Proof and cover jobs: name, sby file, task and proof sizes
FORMAL_PROOFS := \
	fetch_once:sq_fetch.sby:once:small \
	fetch_once_ids:sq_fetch.sby:once_ids:ids \
	arb_wait_pf:sq_arb.sby:pf:small \
	arb_wait_sriov:sq_arb.sby:sriov:small \
	arb_wait_ring:sq_arb.sby:ring:small \
	fetch_reach:sq_fetch.sby:reach:small \
	arb_reach_pf:sq_arb.sby:pf_reach:small \
	arb_reach_sriov:sq_arb.sby:sriov_reach:small \
	arb_reach_ring:sq_arb.sby:ring_reach:small

# Harness simulations: name, top, parameters
FORMAL_SIMS := \
	sim_fetch:tb_mbo_sq_fetch_fv: \
	sim_fetch_small:tb_mbo_sq_fetch_fv: \
	sim_fetch_ids:tb_mbo_sq_fetch_fv:-GRAM_FLOP_BITS=8192 \
	sim_arb_pf:tb_mbo_sq_arb_fv:-GNUM_FUNCS=1,-GIOQ_PER_FUNC=16 \
	sim_arb_sriov:tb_mbo_sq_arb_fv:-GNUM_FUNCS=4,-GIOQ_PER_FUNC=8 \
	sim_arb_ring:tb_mbo_sq_arb_fv:-GNUM_FUNCS=1,-GIOQ_PER_FUNC=16,-GGROUP_SIZE=4

# The small simulation reads the proof package, so every invariant, the buffer words included,
# also runs at the proof sizes.
FORMAL_FETCH_COMMON_SRCS := \
	$(sort $(wildcard $(FORMAL_ROOT)/rtl/common/asap7/*.sv)) \
	$(FORMAL_ROOT)/rtl/common/mbo_ram_sp_macro.sv \
	$(FORMAL_ROOT)/rtl/common/mbo_fifo.sv \
	$(FORMAL_ROOT)/rtl/sq_fetch/mbo_sq_fetch.sv \
	$(FORMAL_ROOT)/dv/sva/mbo_vr_sva.sv \
	$(FORMAL_ROOT)/dv/sva/mbo_fifo_sva.sv \
	$(FORMAL_ROOT)/dv/sva/mbo_sq_fetch_sva.sv \
	$(FORMAL_ROOT)/dv/sva/mbo_sq_fetch_bind.sv \
	$(FORMAL_SRC_DIR)/mbo_sq_fetch_fv_pkg.sv \
	$(FORMAL_SRC_DIR)/mbo_sq_fetch_fv_inv.sv \
	$(FORMAL_SRC_DIR)/mbo_sq_fetch_fv.sv \
	$(FORMAL_SRC_DIR)/mbo_sq_fetch_fv_sva.sv \
	$(FORMAL_SRC_DIR)/mbo_sq_fetch_fv_inv_sva.sv \
	$(FORMAL_SRC_DIR)/mbo_sq_fetch_fv_bind.sv \
	$(FORMAL_SRC_DIR)/tb_mbo_sq_fetch_fv.sv

FORMAL_FETCH_SIM_SRCS := $(FORMAL_ROOT)/rtl/common/mbo_pkg.sv $(FORMAL_ROOT)/rtl/common/mbo_ram_sp.sv \
	$(FORMAL_FETCH_COMMON_SRCS)
FORMAL_FETCH_SMALL_SRCS := $(FORMAL_PKG) $(FORMAL_ROOT)/rtl/common/mbo_ram_sp.sv \
	$(FORMAL_FETCH_COMMON_SRCS)
FORMAL_FETCH_IDS_SRCS := $(FORMAL_IDS_PKG) $(FORMAL_IDS_RAM) $(FORMAL_FETCH_COMMON_SRCS)

FORMAL_ARB_SIM_SRCS := \
	$(FORMAL_ROOT)/rtl/common/mbo_pkg.sv \
	$(FORMAL_ROOT)/rtl/common/mbo_fifo.sv \
	$(FORMAL_ROOT)/rtl/common/mbo_rr_arb.sv \
	$(FORMAL_ROOT)/rtl/sq_arb/mbo_sq_arb_fn.sv \
	$(FORMAL_ROOT)/rtl/sq_arb/mbo_sq_arb_class.sv \
	$(FORMAL_ROOT)/rtl/sq_arb/mbo_sq_arb_claim.sv \
	$(FORMAL_ROOT)/rtl/sq_arb/mbo_sq_arb.sv \
	$(FORMAL_SRC_DIR)/mbo_sq_arb_fv.sv \
	$(FORMAL_SRC_DIR)/mbo_sq_arb_fv_sva.sv \
	$(FORMAL_SRC_DIR)/mbo_sq_arb_fv_bind.sv \
	$(FORMAL_SRC_DIR)/tb_mbo_sq_arb_fv.sv

formal_sim_srcs = $(if $(findstring fetch_small,$(1)),$(FORMAL_FETCH_SMALL_SRCS),$(if \
	$(findstring fetch_ids,$(1)),$(FORMAL_FETCH_IDS_SRCS),$(if \
	$(findstring fetch,$(1)),$(FORMAL_FETCH_SIM_SRCS),$(FORMAL_ARB_SIM_SRCS))))
formal_field = $(word $(2),$(subst :, ,$(1)))
formal_ram = $(if $(filter ids,$(1)),$(FORMAL_IDS_RAM),$(FORMAL_ROOT)/rtl/common/mbo_ram_sp.sv)

.PHONY: formal formal-pkg

# Build each harness simulation
define formal_sim_rule
$(FORMAL_DIR)/$(call formal_field,$(1),1)/Vsim: $(call formal_sim_srcs,$(1))
	@mkdir -p $(FORMAL_DIR)/$(call formal_field,$(1),1)
	@echo "formal: building $(call formal_field,$(1),1)"
	@$(VERILATOR) $(SIM_FLAGS) --top-module $(call formal_field,$(1),2) \
		$(subst $(comma), ,$(call formal_field,$(1),3)) \
		-Mdir $(FORMAL_DIR)/$(call formal_field,$(1),1) -o Vsim $(call formal_sim_srcs,$(1)) \
		> $(FORMAL_DIR)/$(call formal_field,$(1),1)/build.log 2>&1 || \
		(tail -n 30 $(FORMAL_DIR)/$(call formal_field,$(1),1)/build.log; exit 1)
endef
comma := ,
$(foreach s,$(FORMAL_SIMS),$(eval $(call formal_sim_rule,$(s))))

FORMAL_SIM_BINS = $(foreach s,$(FORMAL_SIMS),$(FORMAL_DIR)/$(call formal_field,$(s),1)/Vsim)

# Shrink the slot, ID and claim sizes for the proofs
# The edit is checked line by line, so a renamed constant stops the target instead of proving
# the full size by accident.
formal-pkg: $(FORMAL_PKG) $(FORMAL_IDS_PKG) $(FORMAL_IDS_RAM)

$(FORMAL_PKG): $(FORMAL_ROOT)/rtl/common/mbo_pkg.sv
	@mkdir -p $(FORMAL_DIR)/small
	@sed -e 's/^\(  localparam int FETCH_IO_SLOTS = \)32;/\12;/' \
		-e 's/^\(  localparam int FETCH_ADMIN_SLOTS = \)4;/\12;/' \
		-e 's/^\(  localparam int ID_FETCH_NUM = \)8;/\12;/' \
		-e 's/^\(  localparam int FETCH_MAX_ENTRIES = \)8;/\12;/' \
		-e 's/^\(  localparam int HID_READS = \)4;/\12;/' \
		$(FORMAL_ROOT)/rtl/common/mbo_pkg.sv > $(FORMAL_PKG)
	@test "$$(grep -c -E '^  localparam int (FETCH_IO_SLOTS = 2|FETCH_ADMIN_SLOTS = 2|ID_FETCH_NUM = 2|FETCH_MAX_ENTRIES = 2|HID_READS = 2);' $(FORMAL_PKG))" = 5 || \
		(echo "formal: cannot shrink the fetch sizes in rtl/common/mbo_pkg.sv"; rm -f $(FORMAL_PKG); exit 1)
	@echo "formal: proof package with 2 I/O and 2 admin fetch slots, 2 fetch IDs, 2 entries a claim and 2 reads an ID"

# Give the fetcher four read IDs and two I/O rounds, so that reads can return out of claim order
# and the admin reads meet two I/O reads on the shared ID. The first buffer RAM of 8,192 bits
# would map to the macro model, which the proof does not read, so the RAM model is copied with a
# flop limit to match.
$(FORMAL_IDS_PKG): $(FORMAL_ROOT)/rtl/common/mbo_pkg.sv
	@mkdir -p $(FORMAL_DIR)/ids
	@sed -e 's/^\(  localparam int FETCH_IO_SLOTS = \)32;/\18;/' \
		-e 's/^\(  localparam int FETCH_ADMIN_SLOTS = \)4;/\12;/' \
		-e 's/^\(  localparam int ID_FETCH_NUM = \)8;/\14;/' \
		-e 's/^\(  localparam int FETCH_MAX_ENTRIES = \)8;/\12;/' \
		-e 's/^\(  localparam int HID_READS = \)4;/\12;/' \
		$(FORMAL_ROOT)/rtl/common/mbo_pkg.sv > $(FORMAL_IDS_PKG)
	@test "$$(grep -c -E '^  localparam int (FETCH_IO_SLOTS = 8|FETCH_ADMIN_SLOTS = 2|ID_FETCH_NUM = 4|FETCH_MAX_ENTRIES = 2|HID_READS = 2);' $(FORMAL_IDS_PKG))" = 5 || \
		(echo "formal: cannot shrink the fetch sizes in rtl/common/mbo_pkg.sv"; rm -f $(FORMAL_IDS_PKG); exit 1)
	@echo "formal: proof package with 8 I/O and 2 admin fetch slots, 4 fetch IDs, 2 entries a claim and 2 reads an ID"

$(FORMAL_IDS_RAM): $(FORMAL_ROOT)/rtl/common/mbo_ram_sp.sv
	@mkdir -p $(FORMAL_DIR)/ids
	@sed -e 's/^\(  localparam int FLOP_LIMIT_BITS = \)4096;/\18192;/' \
		$(FORMAL_ROOT)/rtl/common/mbo_ram_sp.sv > $(FORMAL_IDS_RAM)
	@test "$$(grep -c -E '^  localparam int FLOP_LIMIT_BITS = 8192;' $(FORMAL_IDS_RAM))" = 1 || \
		(echo "formal: cannot raise the flop limit in rtl/common/mbo_ram_sp.sv"; rm -f $(FORMAL_IDS_RAM); exit 1)
	@echo "formal: RAM model with a flop limit of 8,192 bits for the proof with 4 fetch IDs"

# List the jobs and run them
formal: formal-pkg $(FORMAL_SIM_BINS)
	@: > $(FORMAL_DIR)/jobs.txt
	@$(foreach p,$(FORMAL_PROOFS),echo "$(call formal_field,$(p),1) sby cd $(FORMAL_DIR) && \
		TMPDIR=/tmp MBO_ROOT=$(FORMAL_ROOT) \
		MBO_FORMAL_PKG=$(FORMAL_DIR)/$(call formal_field,$(p),4)/mbo_pkg.sv \
		MBO_FORMAL_RAM=$(call formal_ram,$(call formal_field,$(p),4)) $(SBY) -f \
		-d $(FORMAL_DIR)/$(call formal_field,$(p),1) \
		$(FORMAL_SRC_DIR)/$(call formal_field,$(p),2) $(call formal_field,$(p),3)" \
		>> $(FORMAL_DIR)/jobs.txt;)
	@$(foreach s,$(FORMAL_SIMS),$(foreach n,$(FORMAL_SIM_SEEDS),echo \
		"$(call formal_field,$(s),1)_s$(n) sim $(FORMAL_DIR)/$(call formal_field,$(s),1)/Vsim +SEED=$(n)" \
		>> $(FORMAL_DIR)/jobs.txt;))
	@FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) $(FORMAL_SRC_DIR)/run_formal.sh $(FORMAL_DIR)/jobs.txt \
		$(FORMAL_DIR)/logs
