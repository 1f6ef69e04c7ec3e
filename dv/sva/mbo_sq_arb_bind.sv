// Submission arbiter checker binds

bind mbo_sq_arb mbo_sq_arb_sva #(
    .NUM_FUNCS   (NUM_FUNCS),
    .IOQ_PER_FUNC(IOQ_PER_FUNC)
) u_mbo_sq_arb_sva (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .arb_qctx_claim_valid     (arb_qctx_claim_valid),
    .arb_qctx_claim           (arb_qctx_claim),
    .qctx_arb_claim_done_valid(qctx_arb_claim_done_valid),
    .qctx_arb_claim_done      (qctx_arb_claim_done),
    .fetch_arb_slot_free      (fetch_arb_slot_free),
    .fetch_arb_admin_held     (fetch_arb_admin_held),
    .parse_arb_entry_done_valid(parse_arb_entry_done_valid),
    .parse_arb_entry_done     (parse_arb_entry_done),
    .ctrl_all_cfg_wr_valid    (ctrl_all_cfg_wr_valid),
    .ctrl_all_cfg_wr          (ctrl_all_cfg_wr),
    .parse_all_io_free        (parse_all_io_free),
    .parse_all_admin_free     (parse_all_admin_free),
    .qctx_arb_sq_ready        (qctx_arb_sq_ready),
    .qctx_arb_sq_prio         (qctx_arb_sq_prio),
    .regs_all_cc              (regs_all_cc),
    .ctrl_all_fn_state        (ctrl_all_fn_state),
    .grant                    (grant),
    .win_gq                   (win_gq),
    .win_weighted             (win_weighted),
    .win_class                (win_class),
    .win_fn                   (win_fn),
    .win_limit                (win_limit),
    .in_flight                (in_flight),
    .win_admin                (win_admin),
    .io_slot_credit           (io_slot_credit),
    .admin_slot_credit        (admin_slot_credit),
    .io_promised_now          (io_promised_now),
    .admin_promised_now       (admin_promised_now),
    .note_ready               (note_ready),
    .note_valid               (note_valid),
    .class_credit             (class_credit),
    .fn_outstanding           (fn_outstanding),
    .fn_limit                 (fn_limit),
    .fn_underflow             (fn_underflow),
    .fn_entries               (fn_entries),
    .admin_head               (admin_head),
    .admin_listed             (admin_listed),
    .admin_waiting            (admin_waiting)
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
