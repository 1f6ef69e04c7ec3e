# Units of the builds

# Every unit of the PF build, then the function arbiter of the SR-IOV build
MBO_UNITS = regs qctx sq_arb sq_fetch cmd_parse prp_walk rd_mover wr_mover cpl intr host_port \
            ctrl err_merge fn_arb

mbo_unit_regs_module      = mbo_regs
mbo_unit_qctx_module      = mbo_qctx
mbo_unit_sq_arb_module    = mbo_sq_arb
mbo_unit_sq_fetch_module  = mbo_sq_fetch
mbo_unit_cmd_parse_module = mbo_cmd_parse
mbo_unit_prp_walk_module  = mbo_prp_walk
mbo_unit_rd_mover_module  = mbo_rd_mover
mbo_unit_wr_mover_module  = mbo_wr_mover
mbo_unit_cpl_module       = mbo_cpl
mbo_unit_intr_module      = mbo_intr
mbo_unit_host_port_module = mbo_host_port
mbo_unit_ctrl_module      = mbo_ctrl
mbo_unit_err_merge_module = mbo_err_merge
mbo_unit_fn_arb_module    = mbo_sq_arb_fn

# Build each unit belongs to
# The function arbiter exists in the SR-IOV build only.
mbo_unit_build = $(if $(filter fn_arb,$(1)),sriov,pf)
MBO_BUILD_UNITS_pf    = $(filter-out fn_arb,$(MBO_UNITS))
MBO_BUILD_UNITS_sriov = $(MBO_UNITS)

# Size parameters of each unit, set from the build as the top sets them
mbo_unit_sizes = $(if $(filter rd_mover wr_mover host_port fn_arb,$(1)),NUM_FUNCS,$(if \
	$(filter err_merge,$(1)),,NUM_FUNCS IOQ_PER_FUNC))
mbo_build_pf_NUM_FUNCS       = 1
mbo_build_pf_IOQ_PER_FUNC    = 128
mbo_build_sriov_NUM_FUNCS    = 32
mbo_build_sriov_IOQ_PER_FUNC = 8

# The merge takes its settings from the top, with a 65-bit record and the
# controller (source 10) never dropping.
mbo_unit_err_merge_params = N_SRC 11 REC_W 65 DEPTH 32 TAG_BIT 0 NO_DROP_MASK 1024

# Layout sizes of units past the limit at their build size
mbo_unit_rd_mover_pnr_params = NUM_FUNCS 1 NUM_TAGS 64 NUM_SLOTS 16

# The fetcher at 16 I/O slots keeps its 8 read IDs, both class rings, the 4 admin
# slots with their buffer macro and shared read ID, the parser queues and the
# drain and offer paths whole. It leaves out half of the I/O slot records, read
# queue places and slot list places, and one of the two I/O buffer macros.
mbo_unit_sq_fetch_pnr_params = IO_SLOTS 16 ADMIN_SLOTS 4

# Parameters of a unit in a build: $(call mbo_unit_params,<unit>,<build>)
mbo_unit_params = $(foreach size,$(call mbo_unit_sizes,$(1)),$(size) $(mbo_build_$(2)_$(size))) \
	$(mbo_unit_$(1)_params)

# Parameters for layout
# A unit past about 40,000 cells is laid out at the reduced size given here. A
# piece takes only the parameters given for it.
mbo_unit_pnr_params = $(strip $(if $(filter $(1),$(MBO_PIECES)),$(mbo_unit_$(1)_pnr_params),$(or \
	$(mbo_unit_$(1)_pnr_params),$(call mbo_unit_params,$(1),$(call mbo_unit_build,$(1))))))

# The walker's list slots and per-tag state
# Sixteen slots keep the list cache in the 256 x 256 macros of the build.
mbo_unit_prp_walk_pnr_params = NUM_FUNCS 1 IOQ_PER_FUNC 128 NUM_IO_TAGS 192 NUM_LIST_SLOTS 16

# Reduced top for the gate-level checks
mbo_unit_nvme_module = mbo_nvme

# Units laid out in pieces
# A piece is one submodule at the parameters its unit gives it, named
# <unit>_<piece>. The unit counts as laid out once every piece is.
mbo_unit_piece_runs = $(addprefix $(1)_,$(mbo_unit_$(1)_pieces))
MBO_SPLIT_UNITS = $(foreach unit,$(MBO_UNITS),$(if $(mbo_unit_$(unit)_pieces),$(unit)))
MBO_PIECES = $(foreach unit,$(MBO_SPLIT_UNITS),$(call mbo_unit_piece_runs,$(unit)))

# Parser in pieces at PF size
# Both dispatch queues have the same parameters, so one layout serves the two.
# The five pipeline stages, the opcode table and the rest of the dispatch stay
# outside the pieces.
mbo_unit_cmd_parse_pieces           = queue held tags
mbo_unit_cmd_parse_queue_module     = mbo_cmd_parse_queue
mbo_unit_cmd_parse_queue_pnr_params = DEPTH 6 NUM_FUNCS 1
mbo_unit_cmd_parse_held_module      = mbo_cmd_parse_held
mbo_unit_cmd_parse_tags_module      = mbo_cmd_parse_tags
mbo_unit_cmd_parse_tags_pnr_params  = NUM_FUNCS 1 IO_TAG_COUNT 1024

# Write mover in pieces at PF size
# Its top holds only the W queue and the AW skid buffer. The request piece keeps
# the descriptors it builds and passes the context piece only the context of
# each push.
mbo_unit_wr_mover_pieces            = align ctx req drain resp
mbo_unit_wr_mover_align_module      = mbo_wr_align
mbo_unit_wr_mover_align_pnr_params  = CONTEXTS 32 RING_BEATS 64
mbo_unit_wr_mover_ctx_module        = mbo_wr_ctx
mbo_unit_wr_mover_ctx_pnr_params    = CONTEXTS 32
mbo_unit_wr_mover_drain_module      = mbo_wr_drain
mbo_unit_wr_mover_drain_pnr_params  = CONTEXTS 32
mbo_unit_wr_mover_req_module        = mbo_wr_req
mbo_unit_wr_mover_req_pnr_params    = NUM_FUNCS 1 CONTEXTS 32
mbo_unit_wr_mover_resp_module       = mbo_wr_resp

# Completion engine in pieces at PF size
# At reduced sizes its list RAMs fall under the macro threshold and become
# flops, so the pieces keep the build size. The CQ engine's queues and skid
# buffers, its ID table, the context RAM, the retire stage and the top's
# queues stay outside the pieces.
mbo_unit_cpl_pieces                 = list derr head pick close
mbo_unit_cpl_list_module            = mbo_cpl_cq_list
mbo_unit_cpl_list_pnr_params        = NUM_FUNCS 1 IOQ_PER_FUNC 128 NUM_TAGS 1088
mbo_unit_cpl_derr_module            = mbo_cpl_derr
mbo_unit_cpl_derr_pnr_params        = NUM_TAGS 1088
mbo_unit_cpl_head_module            = mbo_cpl_head
mbo_unit_cpl_head_pnr_params        = NUM_FUNCS 1 IOQ_PER_FUNC 128
mbo_unit_cpl_pick_module            = mbo_cpl_cq_pick
mbo_unit_cpl_pick_pnr_params        = NUM_FUNCS 1 IOQ_PER_FUNC 128
mbo_unit_cpl_close_module           = mbo_cpl_close

# Walker in pieces
# The list block runs at 13 of the build's 32 slots, the fewest whose cache
# banks (208 lines) still take one 256 x 256 macro each. It leaves out the
# other 19 slots with their state and compares, one level of every select
# over the slots, and the second macro of each bank with its read select.
# The top with its per-tag RAMs and the sweep stay outside the pieces.
mbo_unit_prp_walk_pieces            = list queue
mbo_unit_prp_walk_list_module       = mbo_prp_list
mbo_unit_prp_walk_list_pnr_params   = NUM_SLOTS 13
mbo_unit_prp_walk_queue_module      = mbo_prp_walk_queue
