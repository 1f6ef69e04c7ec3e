// Queue context store checker binds

bind mbo_qctx mbo_qctx_sva #(
    .NUM_QUEUES    (NUM_QUEUES),
    .ERR_FIFO_DEPTH(ERR_FIFO_DEPTH)
) u_mbo_qctx_sva (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .ctrl_qctx_op_valid       (ctrl_qctx_op_valid),
    .qctx_ctrl_op_ready       (qctx_ctrl_op_ready),
    .qctx_ctrl_op_done_valid  (qctx_ctrl_op_done_valid),
    .qctx_regs_qinfo_valid    (qctx_regs_qinfo_valid),
    .qctx_arb_claim_done_valid(qctx_arb_claim_done_valid),
    .qctx_arb_claim_done      (qctx_arb_claim_done),
    .qctx_fetch_claim_valid   (qctx_fetch_claim_valid),
    .qctx_fetch_claim         (qctx_fetch_claim),
    .qctx_arb_sq_ready        (qctx_arb_sq_ready),
    .qctx_parse_sq_valid      (qctx_parse_sq_valid),
    .qctx_parse_sq_deleting   (qctx_parse_sq_deleting),
    .qctx_cpl_post_rsp_valid  (qctx_cpl_post_rsp_valid),
    .qctx_cpl_post_rsp        (qctx_cpl_post_rsp),
    .qctx_err_valid           (qctx_err_valid),
    .qctx_err_record          (qctx_err_record),
    .ctrl_busy                (ctrl_busy),
    .sq_err_valid             (sq_err_valid),
    .cq_err_valid             (cq_err_valid),
    .err_push                 (err_push),
    .err_fifo_count           (err_fifo_count),
    .sq_finish_valid          (sq_finish_valid),
    .flight_checked           (u_sq.u_flight.checked_valid_q),
    .flight_checked_empty     (u_sq.u_flight.count[u_sq.u_flight.checked_index_q] == '0),
    .flight_claimed           (u_sq.u_flight.claim_valid),
    .flight_claimed_full      (u_sq.u_flight.count[u_sq.u_flight.claim_index]
        > ~($bits(u_sq.u_flight.count[0]))'(mbo_pkg::FETCH_MAX_ENTRIES)),
    .flight_created           (u_sq.u_flight.create_valid),
    .flight_create_index      (u_sq.u_flight.create_index),
    .flight_create_counted    (u_sq.u_flight.count[u_sq.u_flight.create_index] != '0),
    .flight_idle              (u_sq.u_flight.idle)
);

bind mbo_qctx mbo_vr_sva #(
    .WIDTH($bits(mbo_pkg::mbo_err_rec_t))
) u_mbo_qctx_err_vr_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(qctx_err_valid),
    .ready(err_qctx_ready),
    .data (qctx_err_record)
);

bind mbo_qctx mbo_vr_sva #(
    .WIDTH($bits(mbo_pkg::mbo_qop_t))
) u_mbo_qctx_ctrl_vr_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(ctrl_qctx_op_valid),
    .ready(qctx_ctrl_op_ready),
    .data (ctrl_qctx_op)
);

bind mbo_qctx mbo_vr_sva #(
    .WIDTH($bits(mbo_pkg::mbo_db_commit_t))
) u_mbo_qctx_commit_vr_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(regs_qctx_commit_valid),
    .ready(qctx_regs_commit_ready),
    .data (regs_qctx_commit)
);

bind mbo_qctx mbo_vr_sva #(
    .WIDTH($bits(mbo_pkg::mbo_claim_req_t))
) u_mbo_qctx_claim_vr_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(arb_qctx_claim_valid),
    .ready(qctx_arb_claim_ready),
    .data (arb_qctx_claim)
);

bind mbo_qctx mbo_vr_sva #(
    .WIDTH($bits(mbo_pkg::mbo_retire_t))
) u_mbo_qctx_retire_vr_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(fetch_qctx_retire_valid),
    .ready(qctx_fetch_retire_ready),
    .data (fetch_qctx_retire)
);

bind mbo_qctx mbo_vr_sva #(
    .WIDTH(mbo_pkg::GQ_W)
) u_mbo_qctx_head_vr_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(cpl_qctx_head_valid),
    .ready(qctx_cpl_head_ready),
    .data (cpl_qctx_head_gq)
);

bind mbo_qctx mbo_vr_sva #(
    .WIDTH(mbo_pkg::GQ_W)
) u_mbo_qctx_post_vr_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(cpl_qctx_post_valid),
    .ready(qctx_cpl_post_ready),
    .data (cpl_qctx_post_gq)
);
