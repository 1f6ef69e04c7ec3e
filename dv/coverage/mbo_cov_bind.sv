// Cover point binds

bind mbo_nvme mbo_nvme_cov #(
    .NUM_FUNCS      (NUM_FUNCS),
    .QUEUES_PER_FUNC(QUEUES_PER_FUNC)
) u_mbo_nvme_cov (
    .clk                    (clk),
    .rst_n                  (rst_n_sync),
    .m_axi_rvalid           (m_axi_rvalid),
    .m_axi_rready           (m_axi_rready),
    .m_axi_rid              (m_axi_rid),
    .m_axi_rresp            (m_axi_rresp),
    .m_axi_bvalid           (m_axi_bvalid),
    .m_axi_bready           (m_axi_bready),
    .m_axi_bid              (m_axi_bid),
    .m_axi_bresp            (m_axi_bresp),
    .err_valid              (err_valid),
    .err_ready              (err_ready),
    .err_record             (err_record),
    .ctrl_qctx_op_valid     (ctrl_qctx_op_valid),
    .qctx_ctrl_op_ready     (qctx_ctrl_op_ready),
    .ctrl_qctx_op           (ctrl_qctx_op),
    .qctx_fetch_claim_valid (qctx_fetch_claim_valid),
    .qctx_fetch_claim       (qctx_fetch_claim),
    .arb_qctx_claim_valid   (arb_qctx_claim_valid),
    .qctx_arb_claim_ready   (qctx_arb_claim_ready),
    .arb_qctx_claim_gq      (arb_qctx_claim.gq),
    .parse_walk_reg_valid   (parse_walk_reg_valid),
    .walk_parse_reg_ready   (walk_parse_reg_ready),
    .parse_walk_reg         (parse_walk_reg),
    .qctx_cpl_post_rsp_valid(qctx_cpl_post_rsp_valid),
    .qctx_cpl_post_rsp      (qctx_cpl_post_rsp),
    .ctrl_all_fn_state      (ctrl_all_fn_state),
    .ctrl_regs_csts         (ctrl_regs_csts),
    .parse_all_io_free      (parse_all_io_free)
);

bind mbo_qctx_sq mbo_qctx_sq_cov u_mbo_qctx_sq_cov (
    .clk       (clk),
    .rst_n     (rst_n),
    .valid_s2  (valid_s2),
    .kind_s2   (op_s2.kind),
    .limit_s2  (op_s2.count),
    .count_s2  (result_s2.count),
    .size_m1_s2(ctx_s2.ram.size_m1),
    .tail_s2   (ctx_s2.ram.tail),
    .fetch_s2  (ctx_s2.ram.fetch)
);

bind mbo_prp_list mbo_prp_list_cov u_mbo_prp_list_cov (
    .clk               (clk),
    .rst_n             (rst_n),
    .lookup_valid      (lookup_valid),
    .lookup_go         (lookup_go),
    .lookup_ok         (lookup_ok),
    .lookup_status     (lookup_status),
    .lookup_bank       (lookup_bank),
    .lookup_blocked    (lookup_blocked),
    .lookup_hit        (lookup_hit),
    .issue_valid       (issue.valid),
    .issue_chain       (issue.chain),
    .issue_with_chain  (issue.with_chain),
    .issue_chained_page(issue.chained_page),
    .issue_last_group  (issue.last_group),
    .issue_lead        (issue.lead),
    .release_valid     (release_valid),
    .release_error     (release_error)
);

bind mbo_prp_list_read mbo_prp_list_read_cov u_mbo_prp_list_read_cov (
    .clk                  (clk),
    .rst_n                (rst_n),
    .beat_valid_s1        (beat_valid_s1),
    .beat_live_s1         (beat_live_s1),
    .read_chain_s1        (beat_read_s1.chain),
    .read_carries_chain_s1(beat_read_s1.carries_chain),
    .read_first_s1        (beat_read_s1.first),
    .read_bank_s1         (beat_read_s1.bank),
    .read_error_s1        (beat_result_s1.read_error),
    .bad_entry_s1         (beat_result_s1.bad_entry),
    .chain_bad_s1         (beat_result_s1.chain_bad)
);

bind mbo_intr_coalesce mbo_intr_coalesce_cov u_mbo_intr_coalesce_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .valid_s2    (valid_s2),
    .tick_s2     (op_s2.kind),
    .immediate_s2(op_s2.immediate),
    .stopped_s2  (fn_stopped[op_s2.fn]),
    .due_valid   (due_valid),
    .counted_s2  (state_s2.count != '0)
);

bind mbo_intr mbo_intr_cov #(
    .NUM_FUNCS      (NUM_FUNCS),
    .QUEUES_PER_FUNC(QUEUES_PER_FUNC),
    .LOCAL_MASKED   (LOCAL_MASKED)
) u_mbo_intr_cov (
    .clk             (clk),
    .rst_n           (rst_n),
    .pending         (pending),
    .vector_mask     (vector_mask),
    .eligible_next   (eligible_next),
    .local_mask_first(local_mask[0][LOCAL_MASKED-1:0]),
    .cfg_msix_en     (cfg_msix_en),
    .cfg_msix_fn_mask(cfg_msix_fn_mask),
    .scan_send       (scan_send)
);

bind mbo_sq_arb_fn mbo_sq_arb_fn_cov #(
    .NUM_FUNCS(NUM_FUNCS)
) u_mbo_sq_arb_fn_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .grant         (grant),
    .grant_onehot  (grant_onehot),
    .fn_work       (fn_work),
    .fn_below_limit(fn_below_limit),
    .has_credit    (has_credit),
    .fn_new_round  (fn_new_round)
);
