// Completion engine checker binds

bind mbo_cpl mbo_cpl_sva u_mbo_cpl_sva (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .cpl_parse_free_valid  (cpl_parse_free_valid),
    .parse_cpl_free_ready  (parse_cpl_free_ready),
    .cpl_parse_free_tag    (cpl_parse_free_tag),
    .cpl_arb_tag_free_valid(cpl_arb_tag_free_valid),
    .cpl_hport_aw_valid    (cpl_hport_aw_valid),
    .cpl_hport_aw          (cpl_hport_aw),
    .cpl_hport_w_valid     (cpl_hport_w_valid),
    .cpl_hport_w           (cpl_hport_w),
    .hport_cpl_b_valid     (hport_cpl_b_valid),
    .hport_cpl_b           (hport_cpl_b),
    .claim_rsp_push        (parse_cpl_claim_rsp_valid),
    .claim_rsp_room        (u_claim_pend.in_ready),
    .claim_rsp_flight      (u_claim_flight.out_valid),
    .done_push             (wr_cpl_drain_done_valid),
    .done_room             (u_close.u_done_fifo.in_ready),
    .closed_push           (rd_cpl_close_done_valid),
    .closed_room           (u_close.u_closed_fifo.in_ready),
    .head_rsp_push         (qctx_cpl_head_rsp_valid),
    .head_rsp_room         (u_head.u_head_rsp.in_ready),
    .post_rsp_push         (qctx_cpl_post_rsp_valid),
    .post_rsp_room         (u_cq.u_post_rsp.in_ready),
    .pop_start             (u_cq.pop_start),
    .pop_start_tag         (u_cq.pop_start_tag),
    .pop_head_tag          (u_cq.u_list.list_head[u_cq.pop_start_cq]),
    .derr_query_valid      (u_cq.read_valid_s2),
    .derr_query_tag        (derr_query_tag),
    .derr_answer_list      (derr_query_list),
    .derr_answer_transfer  (derr_query_transfer),
    .walk_cpl_derr_valid   (walk_cpl_derr_valid),
    .walk_cpl_derr_tag     (walk_cpl_derr.tag),
    .walk_cpl_derr_kind    (walk_cpl_derr.kind),
    .rd_cpl_derr_valid     (rd_cpl_derr_valid),
    .rd_cpl_derr_tag       (rd_cpl_derr.tag),
    .rd_cpl_derr_kind      (rd_cpl_derr.kind),
    .wr_cpl_derr_valid     (wr_cpl_derr_valid),
    .wr_cpl_derr_tag       (wr_cpl_derr.tag),
    .wr_cpl_derr_kind      (wr_cpl_derr.kind)
);

bind mbo_cpl mbo_vr_sva #(
    .WIDTH(mbo_pkg::TAG_W)
) u_claim_vr (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(cpl_parse_claim_valid),
    .ready(parse_cpl_claim_ready),
    .data (cpl_parse_claim_tag)
);

bind mbo_cpl mbo_vr_sva #(
    .WIDTH(mbo_pkg::TAG_W)
) u_free_vr (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(cpl_parse_free_valid),
    .ready(parse_cpl_free_ready),
    .data (cpl_parse_free_tag)
);

bind mbo_cpl mbo_vr_sva #(
    .WIDTH($bits(mbo_pkg::mbo_tag_t))
) u_drain_vr (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(cpl_wr_drain_valid),
    .ready(wr_cpl_drain_ready),
    .data (cpl_wr_drain)
);

bind mbo_cpl mbo_vr_sva #(
    .WIDTH($bits(mbo_pkg::mbo_tag_t))
) u_walk_close_vr (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(cpl_walk_close_valid),
    .ready(walk_cpl_close_ready),
    .data (cpl_walk_close)
);

bind mbo_cpl mbo_vr_sva #(
    .WIDTH($bits(mbo_pkg::mbo_tag_t))
) u_rd_close_vr (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(cpl_rd_close_valid),
    .ready(rd_cpl_close_ready),
    .data (cpl_rd_close)
);

bind mbo_cpl mbo_vr_sva #(
    .WIDTH(mbo_pkg::GQ_W)
) u_head_vr (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(cpl_qctx_head_valid),
    .ready(qctx_cpl_head_ready),
    .data (cpl_qctx_head_gq)
);

bind mbo_cpl mbo_vr_sva #(
    .WIDTH(mbo_pkg::GQ_W)
) u_post_vr (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(cpl_qctx_post_valid),
    .ready(qctx_cpl_post_ready),
    .data (cpl_qctx_post_gq)
);

bind mbo_cpl mbo_vr_sva #(
    .WIDTH($bits(mbo_pkg::mbo_ax_t))
) u_aw_vr (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(cpl_hport_aw_valid),
    .ready(hport_cpl_aw_ready),
    .data (cpl_hport_aw)
);

bind mbo_cpl mbo_vr_sva #(
    .WIDTH($bits(mbo_pkg::mbo_w_t))
) u_w_vr (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(cpl_hport_w_valid),
    .ready(hport_cpl_w_ready),
    .data (cpl_hport_w)
);

bind mbo_cpl mbo_vr_sva #(
    .WIDTH($bits(mbo_pkg::mbo_cqe_done_t))
) u_intr_vr (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(cpl_intr_cqe_valid),
    .ready(intr_cpl_cqe_ready),
    .data (cpl_intr_cqe)
);

bind mbo_cpl mbo_vr_sva #(
    .WIDTH($bits(mbo_pkg::mbo_err_rec_t))
) u_err_vr (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(cpl_err_valid),
    .ready(err_cpl_ready),
    .data (cpl_err_record)
);

bind mbo_cpl_cq mbo_cpl_park_sva #(
    .NUM_QUEUES(NUM_QUEUES)
) u_park_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .list_nonempty    (list_nonempty),
    .cq_busy          (u_pick.cq_busy),
    .cq_blocked       (u_pick.cq_blocked),
    .cq_dropping      (cq_dropping),
    .cq_disabling     (u_pick.cq_disabling),
    .post_credit      (post_credit),
    .post_valid       (post_wait_out_valid),
    .post_fire        (post_fire),
    .post_drop        (post_drop),
    .post_fn_disabling(ctrl_all_fn_state[post_wait_out.fn].disabling),
    .post_gq          (cpl_qctx_post_gq),
    .post_rsp_valid   (qctx_cpl_post_rsp_valid),
    .post_rsp_full    (qctx_cpl_post_rsp.valid && qctx_cpl_post_rsp.full),
    .cq_head_valid    (qctx_cpl_cq_head_valid),
    .cq_head_gq       (qctx_cpl_cq_head_gq),
    .cq_deleted_valid (qctx_cpl_cq_deleted_valid),
    .cq_deleted_gq    (qctx_cpl_cq_deleted_gq),
    .pick             (u_pick.pick),
    .pick_select      (u_pick.pick_select),
    .eligible         (u_pick.eligible)
);
