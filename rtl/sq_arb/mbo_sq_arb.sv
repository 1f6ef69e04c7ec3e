// Submission arbiter

module mbo_sq_arb
  import mbo_pkg::*;
#(
  parameter int NUM_FUNCS = PF_FUNCS,
  parameter int IOQ_PER_FUNC = PF_IOQ_PER_FUNC,
  localparam int QUEUES_PER_FUNC = IOQ_PER_FUNC + 1,
  localparam int NUM_QUEUES = NUM_FUNCS * QUEUES_PER_FUNC
) (
  input  logic                                clk,
  input  logic                                rst_n,

  // Queue context store
  input  logic          [NUM_QUEUES-1:0]      qctx_arb_sq_ready,
  input  logic          [NUM_QUEUES-1:0][1:0] qctx_arb_sq_prio,
  output logic                                arb_qctx_claim_valid,
  input  logic                                qctx_arb_claim_ready,
  output mbo_claim_req_t                      arb_qctx_claim,
  input  logic                                qctx_arb_claim_done_valid,
  input  mbo_claim_done_t                     qctx_arb_claim_done,

  // Fetch slots
  input  logic                                fetch_arb_slot_free,

  // Tag pools
  input  logic                                parse_arb_entry_done_valid,
  input  mbo_entry_done_t                     parse_arb_entry_done,
  input  logic          [TAG_W-1:0]           parse_all_io_free,
  input  logic          [MAX_FUNCS-1:0][6:0]  parse_all_admin_free,
  input  logic                                cpl_arb_tag_free_valid,
  input  mbo_tag_free_t                       cpl_arb_tag_free,

  // Controller and register state
  input  mbo_cc_t       [MAX_FUNCS-1:0]       regs_all_cc,
  input  mbo_fn_state_t [MAX_FUNCS-1:0]       ctrl_all_fn_state,
  input  logic                                ctrl_all_cfg_wr_valid,
  input  mbo_cfg_wr_t                         ctrl_all_cfg_wr
);

endmodule
