// Completion engine under test

  // The including module must declare NUM_FUNCS, IOQ_PER_FUNC, NUM_TAGS and the wires of
  // tb_mbo_qctx_cpl_wires.svh and tb_mbo_wr_cpl_wires.svh ahead of this file. The walker, read
  // mover and interrupt sides are tied off, because no unit bench of the engine models them.
  // The stops are left for the bench to watch.
  logic                               cpl_req_valid;
  logic                               cpl_req_ready;
  mbo_cpl_req_t                       cpl_req;
  logic                               cpl_parse_claim_valid;
  logic                               parse_cpl_claim_ready;
  logic               [    TAG_W-1:0] cpl_parse_claim_tag;
  logic                               parse_cpl_claim_rsp_valid;
  mbo_cpl_claim_rsp_t                 parse_cpl_claim_rsp;
  logic                               cpl_parse_free_valid;
  logic                               parse_cpl_free_ready;
  logic               [    TAG_W-1:0] cpl_parse_free_tag;
  logic                               cpl_arb_tag_free_valid;
  mbo_tag_free_t                      cpl_arb_tag_free;
  logic                               cpl_walk_close_valid;
  mbo_tag_t                           cpl_walk_close;
  logic                               cpl_rd_close_valid;
  mbo_tag_t                           cpl_rd_close;
  logic                               rd_cpl_close_done_valid;
  mbo_tag_t                           rd_cpl_close_done;
  logic                               cpl_walk_stop_valid;
  mbo_tag_t                           cpl_walk_stop;
  logic                               cpl_rd_stop_valid;
  mbo_tag_t                           cpl_rd_stop;
  logic                               cpl_walk_derr_ready;
  logic                               cpl_rd_derr_ready;
  logic                               cpl_hport_aw_valid;
  logic                               hport_cpl_aw_ready;
  mbo_ax_t                            cpl_hport_aw;
  logic                               cpl_hport_w_valid;
  logic                               hport_cpl_w_ready;
  mbo_w_t                             cpl_hport_w;
  logic                               hport_cpl_b_valid;
  mbo_b_t                             hport_cpl_b;
  logic                               cpl_intr_cqe_valid;
  mbo_cqe_done_t                      cpl_intr_cqe;
  mbo_fn_state_t      [MAX_FUNCS-1:0] ctrl_all_fn_state;
  logic               [MAX_FUNCS-1:0] cpl_ctrl_fn_idle;
  logic                               cpl_err_valid;
  logic                               err_cpl_ready;
  mbo_err_rec_t                       cpl_err_record;

  mbo_cpl #(
      .NUM_FUNCS   (NUM_FUNCS),
      .IOQ_PER_FUNC(IOQ_PER_FUNC),
      .NUM_TAGS    (NUM_TAGS)
  ) u_cpl (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cpl_req_valid            (cpl_req_valid),
      .cpl_req_ready            (cpl_req_ready),
      .cpl_req                  (cpl_req),
      .cpl_parse_claim_valid    (cpl_parse_claim_valid),
      .parse_cpl_claim_ready    (parse_cpl_claim_ready),
      .cpl_parse_claim_tag      (cpl_parse_claim_tag),
      .parse_cpl_claim_rsp_valid(parse_cpl_claim_rsp_valid),
      .parse_cpl_claim_rsp      (parse_cpl_claim_rsp),
      .cpl_parse_free_valid     (cpl_parse_free_valid),
      .parse_cpl_free_ready     (parse_cpl_free_ready),
      .cpl_parse_free_tag       (cpl_parse_free_tag),
      .cpl_arb_tag_free_valid   (cpl_arb_tag_free_valid),
      .cpl_arb_tag_free         (cpl_arb_tag_free),
      .cpl_wr_drain_valid       (cpl_wr_drain_valid),
      .wr_cpl_drain_ready       (wr_cpl_drain_ready),
      .cpl_wr_drain             (cpl_wr_drain),
      .wr_cpl_drain_done_valid  (wr_cpl_drain_done_valid),
      .wr_cpl_drain_done        (wr_cpl_drain_done),
      .cpl_walk_close_valid     (cpl_walk_close_valid),
      .walk_cpl_close_ready     (1'b1),
      .cpl_walk_close           (cpl_walk_close),
      .cpl_rd_close_valid       (cpl_rd_close_valid),
      .rd_cpl_close_ready       (1'b1),
      .cpl_rd_close             (cpl_rd_close),
      .rd_cpl_close_done_valid  (rd_cpl_close_done_valid),
      .rd_cpl_close_done        (rd_cpl_close_done),
      .cpl_walk_stop_valid      (cpl_walk_stop_valid),
      .cpl_walk_stop            (cpl_walk_stop),
      .cpl_rd_stop_valid        (cpl_rd_stop_valid),
      .cpl_rd_stop              (cpl_rd_stop),
      .walk_cpl_derr_valid      (1'b0),
      .cpl_walk_derr_ready      (cpl_walk_derr_ready),
      .walk_cpl_derr            ('0),
      .rd_cpl_derr_valid        (1'b0),
      .cpl_rd_derr_ready        (cpl_rd_derr_ready),
      .rd_cpl_derr              ('0),
      .wr_cpl_derr_valid        (wr_cpl_derr_valid),
      .cpl_wr_derr_ready        (cpl_wr_derr_ready),
      .wr_cpl_derr              (wr_cpl_derr),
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
      .cpl_hport_aw_valid       (cpl_hport_aw_valid),
      .hport_cpl_aw_ready       (hport_cpl_aw_ready),
      .cpl_hport_aw             (cpl_hport_aw),
      .cpl_hport_w_valid        (cpl_hport_w_valid),
      .hport_cpl_w_ready        (hport_cpl_w_ready),
      .cpl_hport_w              (cpl_hport_w),
      .hport_cpl_b_valid        (hport_cpl_b_valid),
      .hport_cpl_b              (hport_cpl_b),
      .cpl_intr_cqe_valid       (cpl_intr_cqe_valid),
      .intr_cpl_cqe_ready       (1'b1),
      .cpl_intr_cqe             (cpl_intr_cqe),
      .ctrl_all_fn_state        (ctrl_all_fn_state),
      .cpl_ctrl_fn_idle         (cpl_ctrl_fn_idle),
      .cpl_err_valid            (cpl_err_valid),
      .err_cpl_ready            (err_cpl_ready),
      .cpl_err_record           (cpl_err_record)
  );
