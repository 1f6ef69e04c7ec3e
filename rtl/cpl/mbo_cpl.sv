// Completion engine

module mbo_cpl
  import mbo_pkg::*;
#(
  parameter int NUM_FUNCS = PF_FUNCS,
  parameter int IOQ_PER_FUNC = PF_IOQ_PER_FUNC,
  localparam int QUEUES_PER_FUNC = IOQ_PER_FUNC + 1,
  localparam int NUM_QUEUES = NUM_FUNCS * QUEUES_PER_FUNC
) (
  input  logic                          clk,
  input  logic                          rst_n,

  // Completion port
  input  logic                          cpl_req_valid,
  output logic                          cpl_req_ready,
  input  mbo_cpl_req_t                  cpl_req,

  // Command table
  output logic                          cpl_parse_claim_valid,
  input  logic                          parse_cpl_claim_ready,
  output logic          [TAG_W-1:0]     cpl_parse_claim_tag,
  input  logic                          parse_cpl_claim_rsp_valid,
  input  mbo_cpl_claim_rsp_t            parse_cpl_claim_rsp,
  output logic                          cpl_parse_free_valid,
  input  logic                          parse_cpl_free_ready,
  output logic          [TAG_W-1:0]     cpl_parse_free_tag,
  output logic                          cpl_arb_tag_free_valid,
  output mbo_tag_free_t                 cpl_arb_tag_free,

  // Drain and close
  output logic                          cpl_wr_drain_valid,
  input  logic                          wr_cpl_drain_ready,
  output mbo_tag_t                      cpl_wr_drain,
  input  logic                          wr_cpl_drain_done_valid,
  input  mbo_tag_t                      wr_cpl_drain_done,
  output logic                          cpl_walk_close_valid,
  input  logic                          walk_cpl_close_ready,
  output mbo_tag_t                      cpl_walk_close,
  output logic                          cpl_rd_close_valid,
  input  logic                          rd_cpl_close_ready,
  output mbo_tag_t                      cpl_rd_close,
  input  logic                          rd_cpl_close_done_valid,
  input  mbo_tag_t                      rd_cpl_close_done,

  // Data errors
  input  logic                          walk_cpl_derr_valid,
  output logic                          cpl_walk_derr_ready,
  input  mbo_data_err_t                 walk_cpl_derr,
  input  logic                          rd_cpl_derr_valid,
  output logic                          cpl_rd_derr_ready,
  input  mbo_data_err_t                 rd_cpl_derr,
  input  logic                          wr_cpl_derr_valid,
  output logic                          cpl_wr_derr_ready,
  input  mbo_data_err_t                 wr_cpl_derr,

  // Queue context store
  output logic                          cpl_qctx_head_valid,
  input  logic                          qctx_cpl_head_ready,
  output logic          [GQ_W-1:0]      cpl_qctx_head_gq,
  input  logic                          qctx_cpl_head_rsp_valid,
  input  mbo_head_rsp_t                 qctx_cpl_head_rsp,
  output logic                          cpl_qctx_post_valid,
  input  logic                          qctx_cpl_post_ready,
  output logic          [GQ_W-1:0]      cpl_qctx_post_gq,
  input  logic                          qctx_cpl_post_rsp_valid,
  input  mbo_post_rsp_t                 qctx_cpl_post_rsp,
  input  logic                          qctx_cpl_cq_head_valid,
  input  logic          [GQ_W-1:0]      qctx_cpl_cq_head_gq,

  // Host port CQE writes
  output logic                          cpl_hport_aw_valid,
  input  logic                          hport_cpl_aw_ready,
  output mbo_ax_t                       cpl_hport_aw,
  output logic                          cpl_hport_w_valid,
  input  logic                          hport_cpl_w_ready,
  output mbo_w_t                        cpl_hport_w,
  input  logic                          hport_cpl_b_valid,
  input  mbo_b_t                        hport_cpl_b,

  // Interrupt block
  output logic                          cpl_intr_cqe_valid,
  input  logic                          intr_cpl_cqe_ready,
  output mbo_cqe_done_t                 cpl_intr_cqe,

  // Controller
  input  mbo_fn_state_t [MAX_FUNCS-1:0] ctrl_all_fn_state,
  output logic          [MAX_FUNCS-1:0] cpl_ctrl_fn_idle,

  // Error records
  output logic                          cpl_err_valid,
  input  logic                          err_cpl_ready,
  output mbo_err_rec_t                  cpl_err_record
);

endmodule
