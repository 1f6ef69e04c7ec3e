// Completion engine and queue context wires

  logic                     cpl_qctx_head_valid;
  logic                     qctx_cpl_head_ready;
  logic          [GQ_W-1:0] cpl_qctx_head_gq;
  logic                     qctx_cpl_head_rsp_valid;
  mbo_head_rsp_t            qctx_cpl_head_rsp;
  logic                     cpl_qctx_post_valid;
  logic                     qctx_cpl_post_ready;
  logic          [GQ_W-1:0] cpl_qctx_post_gq;
  logic      [CQ_GEN_W-1:0] cpl_qctx_post_gen;
  logic                     qctx_cpl_post_rsp_valid;
  mbo_post_rsp_t            qctx_cpl_post_rsp;
  logic                     qctx_cpl_cq_head_valid;
  logic          [GQ_W-1:0] qctx_cpl_cq_head_gq;
  logic                     qctx_cpl_cq_deleted_valid;
  logic          [GQ_W-1:0] qctx_cpl_cq_deleted_gq;
