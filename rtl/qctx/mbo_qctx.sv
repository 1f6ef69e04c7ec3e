// Queue context store

module mbo_qctx
  import mbo_pkg::*;
#(
  parameter int NUM_FUNCS = PF_FUNCS,
  parameter int IOQ_PER_FUNC = PF_IOQ_PER_FUNC,
  localparam int QUEUES_PER_FUNC = IOQ_PER_FUNC + 1,
  localparam int NUM_QUEUES = NUM_FUNCS * QUEUES_PER_FUNC
) (
  input  logic                           clk,
  input  logic                           rst_n,

  // Controller
  input  logic                           ctrl_qctx_op_valid,
  output logic                           qctx_ctrl_op_ready,
  input  mbo_qop_t                       ctrl_qctx_op,
  output logic                           qctx_ctrl_op_done_valid,
  output logic          [3:0]            qctx_ctrl_op_status,

  // Register block
  input  logic                           regs_qctx_commit_valid,
  output logic                           qctx_regs_commit_ready,
  input  mbo_db_commit_t                 regs_qctx_commit,
  output logic                           qctx_regs_qinfo_valid,
  output mbo_qinfo_t                     qctx_regs_qinfo,

  // Submission arbiter
  input  logic                           arb_qctx_claim_valid,
  output logic                           qctx_arb_claim_ready,
  input  mbo_claim_req_t                 arb_qctx_claim,
  output logic                           qctx_arb_claim_done_valid,
  output mbo_claim_done_t                qctx_arb_claim_done,
  output logic          [NUM_QUEUES-1:0] qctx_arb_sq_ready,
  output logic          [NUM_QUEUES-1:0][1:0] qctx_arb_sq_prio,

  // Submission fetcher
  output logic                           qctx_fetch_claim_valid,
  output mbo_claim_t                     qctx_fetch_claim,
  input  logic                           fetch_qctx_retire_valid,
  output logic                           qctx_fetch_retire_ready,
  input  mbo_retire_t                    fetch_qctx_retire,

  // Command parser
  output logic          [NUM_QUEUES-1:0] qctx_parse_sq_valid,
  output logic          [NUM_QUEUES-1:0] qctx_parse_sq_deleting,

  // Completion engine
  input  logic                           cpl_qctx_head_valid,
  output logic                           qctx_cpl_head_ready,
  input  logic          [GQ_W-1:0]       cpl_qctx_head_gq,
  output logic                           qctx_cpl_head_rsp_valid,
  output mbo_head_rsp_t                  qctx_cpl_head_rsp,
  input  logic                           cpl_qctx_post_valid,
  output logic                           qctx_cpl_post_ready,
  input  logic          [GQ_W-1:0]       cpl_qctx_post_gq,
  output logic                           qctx_cpl_post_rsp_valid,
  output mbo_post_rsp_t                  qctx_cpl_post_rsp,
  output logic                           qctx_cpl_cq_head_valid,
  output logic          [GQ_W-1:0]       qctx_cpl_cq_head_gq,

  // Error records
  output logic                           qctx_err_valid,
  input  logic                           err_qctx_ready,
  output mbo_err_rec_t                   qctx_err_record
);

endmodule
