// Queue context store under test

  // The including module must declare NUM_FUNCS, IOQ_PER_FUNC and the wires of
  // tb_mbo_qctx_cpl_wires.svh ahead of this file, and drive the function state and the
  // checked entries.
  logic                                                  ctrl_qctx_op_valid;
  logic                                                  qctx_ctrl_op_ready;
  mbo_qop_t                                              ctrl_qctx_op;
  logic                                                  qctx_ctrl_op_done_valid;
  logic            [                           3:0]      qctx_ctrl_op_status;
  logic                                                  regs_qctx_commit_valid;
  logic                                                  qctx_regs_commit_ready;
  mbo_db_commit_t                                        regs_qctx_commit;
  logic                                                  qctx_regs_qinfo_valid;
  mbo_qinfo_t                                            qctx_regs_qinfo;
  logic                                                  arb_qctx_claim_valid;
  logic                                                  qctx_arb_claim_ready;
  mbo_claim_req_t                                        arb_qctx_claim;
  logic                                                  qctx_arb_claim_done_valid;
  mbo_claim_done_t                                       qctx_arb_claim_done;
  logic            [NUM_FUNCS*(IOQ_PER_FUNC+1)-1:0]      qctx_arb_sq_ready;
  logic            [NUM_FUNCS*(IOQ_PER_FUNC+1)-1:0][1:0] qctx_arb_sq_prio;
  logic                                                  qctx_fetch_claim_valid;
  mbo_claim_t                                            qctx_fetch_claim;
  logic                                                  fetch_qctx_retire_valid;
  logic                                                  qctx_fetch_retire_ready;
  mbo_retire_t                                           fetch_qctx_retire;
  logic            [NUM_FUNCS*(IOQ_PER_FUNC+1)-1:0]      qctx_parse_sq_valid;
  logic            [NUM_FUNCS*(IOQ_PER_FUNC+1)-1:0]      qctx_parse_sq_deleting;
  logic [NUM_FUNCS*(IOQ_PER_FUNC+1)-1:0][GQ_W-1:0] qctx_parse_sq_cq;
  logic [NUM_FUNCS*(IOQ_PER_FUNC+1)-1:0][CQ_GEN_W-1:0] qctx_parse_cq_gen;
  logic                                                  parse_qctx_checked_valid;
  mbo_fn_state_t   [                 MAX_FUNCS-1:0]      qctx_fn_state;
  logic            [                      GQ_W-1:0]      parse_qctx_checked_gq;
  logic                                                  qctx_err_valid;
  logic                                                  err_qctx_ready;
  mbo_err_rec_t                                          qctx_err_record;
  logic                                                  qctx_err_drop;

  mbo_qctx #(
      .NUM_FUNCS   (NUM_FUNCS),
      .IOQ_PER_FUNC(IOQ_PER_FUNC)
  ) u_qctx (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ctrl_qctx_op_valid       (ctrl_qctx_op_valid),
      .qctx_ctrl_op_ready       (qctx_ctrl_op_ready),
      .ctrl_qctx_op             (ctrl_qctx_op),
      .qctx_ctrl_op_done_valid  (qctx_ctrl_op_done_valid),
      .qctx_ctrl_op_status      (qctx_ctrl_op_status),
      .regs_qctx_commit_valid   (regs_qctx_commit_valid),
      .qctx_regs_commit_ready   (qctx_regs_commit_ready),
      .regs_qctx_commit         (regs_qctx_commit),
      .qctx_regs_qinfo_valid    (qctx_regs_qinfo_valid),
      .qctx_regs_qinfo          (qctx_regs_qinfo),
      .arb_qctx_claim_valid     (arb_qctx_claim_valid),
      .qctx_arb_claim_ready     (qctx_arb_claim_ready),
      .arb_qctx_claim           (arb_qctx_claim),
      .qctx_arb_claim_done_valid(qctx_arb_claim_done_valid),
      .qctx_arb_claim_done      (qctx_arb_claim_done),
      .qctx_arb_sq_ready        (qctx_arb_sq_ready),
      .qctx_arb_sq_prio         (qctx_arb_sq_prio),
      .qctx_fetch_claim_valid   (qctx_fetch_claim_valid),
      .qctx_fetch_claim         (qctx_fetch_claim),
      .fetch_qctx_retire_valid  (fetch_qctx_retire_valid),
      .qctx_fetch_retire_ready  (qctx_fetch_retire_ready),
      .fetch_qctx_retire        (fetch_qctx_retire),
      .qctx_parse_sq_valid      (qctx_parse_sq_valid),
      .qctx_parse_sq_deleting   (qctx_parse_sq_deleting),
      .qctx_parse_sq_cq         (qctx_parse_sq_cq),
      .qctx_parse_cq_gen        (qctx_parse_cq_gen),
      .parse_qctx_checked_valid (parse_qctx_checked_valid),
      .parse_qctx_checked_gq    (parse_qctx_checked_gq),
      .ctrl_all_fn_state        (qctx_fn_state),
      .cpl_qctx_head_valid      (cpl_qctx_head_valid),
      .qctx_cpl_head_ready      (qctx_cpl_head_ready),
      .cpl_qctx_head_gq         (cpl_qctx_head_gq),
      .qctx_cpl_head_rsp_valid  (qctx_cpl_head_rsp_valid),
      .qctx_cpl_head_rsp        (qctx_cpl_head_rsp),
      .cpl_qctx_post_valid      (cpl_qctx_post_valid),
      .qctx_cpl_post_ready      (qctx_cpl_post_ready),
      .cpl_qctx_post_gq         (cpl_qctx_post_gq),
      .cpl_qctx_post_gen        (cpl_qctx_post_gen),
      .qctx_cpl_post_rsp_valid  (qctx_cpl_post_rsp_valid),
      .qctx_cpl_post_rsp        (qctx_cpl_post_rsp),
      .qctx_cpl_cq_head_valid   (qctx_cpl_cq_head_valid),
      .qctx_cpl_cq_head_gq      (qctx_cpl_cq_head_gq),
      .qctx_cpl_cq_deleted_valid(qctx_cpl_cq_deleted_valid),
      .qctx_cpl_cq_deleted_gq   (qctx_cpl_cq_deleted_gq),
      .qctx_err_valid           (qctx_err_valid),
      .err_qctx_ready           (err_qctx_ready),
      .qctx_err_record          (qctx_err_record),
      .qctx_err_drop            (qctx_err_drop)
  );
