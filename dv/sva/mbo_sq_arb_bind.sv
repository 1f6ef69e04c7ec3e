// Submission arbiter checker binds

bind mbo_sq_arb mbo_sq_arb_sva #(
    .NUM_FUNCS (NUM_FUNCS),
    .NUM_QUEUES(NUM_QUEUES)
) u_mbo_sq_arb_sva (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .arb_qctx_claim_valid     (arb_qctx_claim_valid),
    .arb_qctx_claim           (arb_qctx_claim),
    .qctx_arb_claim_done_valid(qctx_arb_claim_done_valid),
    .parse_all_io_free        (parse_all_io_free),
    .parse_all_admin_free     (parse_all_admin_free),
    .grant                    (grant),
    .win_gq                   (win_gq),
    .in_flight                (in_flight),
    .fetch_credit             (fetch_credit),
    .io_promised_now          (io_promised_now),
    .admin_promised_now       (admin_promised_now),
    .note_ready               (note_ready),
    .note_valid               (note_valid),
    .wrr_credit               (wrr_credit),
    .wrr_reserved             (wrr_reserved)
);

bind mbo_sq_arb mbo_vr_sva #(
    .WIDTH($bits(mbo_pkg::mbo_claim_req_t))
) u_mbo_sq_arb_claim_vr_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(arb_qctx_claim_valid),
    .ready(qctx_arb_claim_ready),
    .data (arb_qctx_claim)
);
