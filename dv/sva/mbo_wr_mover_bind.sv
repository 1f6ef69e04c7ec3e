// Write mover checker binds

bind mbo_wr_mover mbo_wr_mover_sva #(
    .CONTEXTS  (CONTEXTS),
    .RING_BEATS(RING_BEATS)
) u_mbo_wr_mover_sva (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .walk_wr_rsp_valid      (walk_wr_rsp_valid),
    .walk_wait              (walk_wait),
    .wr_hport_aw_valid      (wr_hport_aw_valid),
    .wr_hport_aw            (wr_hport_aw),
    .wr_hport_w_valid       (wr_hport_w_valid),
    .wr_hport_w             (wr_hport_w),
    .hport_wr_b_valid       (hport_wr_b_valid),
    .hport_wr_b             (hport_wr_b),
    .id_busy                (id_busy),
    .ctx_valid_bits         (ctx_valid_bits),
    .ctx_tag_bits           (ctx_tag_bits),
    .ctx_used               (ctx_used),
    .wr_cpl_drain_done_valid(wr_cpl_drain_done_valid),
    .wr_cpl_drain_done      (wr_cpl_drain_done),
    .wr_err_valid           (wr_err_valid),
    .err_wr_ready           (err_wr_ready),
    .wr_err_record          (wr_err_record),
    .err_wr_taken_valid     (err_wr_taken_valid),
    .err_wr_taken           (err_wr_taken),
    .record_write_valid     (record_write_valid),
    .record_write_tag       (record_write_tag),
    .record_excess_valid    (record_excess_valid),
    .record_excess_tag      (record_excess_tag)
);

bind mbo_wr_req mbo_wr_req_sva #(
    .CONTEXTS(CONTEXTS)
) u_mbo_wr_req_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .walk_issue      (walk_issue),
    .walk_issue_ctx  (CONTEXTS'(1) << sel),
    .ctx_walking     (ctx_walking),
    .walk_ctx_ready  (walk_ctx_ready),
    .req_err_push    (req_err_push),
    .req_err_in_ready(req_err_in_ready),
    .desc_push       (desc_push),
    .desc_in_ready   (desc_in_ready)
);

bind mbo_wr_mover mbo_vr_sva #(
    .WIDTH($bits(mbo_pkg::mbo_chunk_req_t))
) u_walk_req_vr (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(wr_walk_req_valid),
    .ready(walk_wr_req_ready),
    .data (wr_walk_req)
);

bind mbo_wr_mover mbo_vr_sva #(
    .WIDTH($bits(mbo_pkg::mbo_ax_t))
) u_aw_vr (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(wr_hport_aw_valid),
    .ready(hport_wr_aw_ready),
    .data (wr_hport_aw)
);

bind mbo_wr_mover mbo_vr_sva #(
    .WIDTH($bits(mbo_pkg::mbo_w_t))
) u_w_vr (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(wr_hport_w_valid),
    .ready(hport_wr_w_ready),
    .data (wr_hport_w)
);

bind mbo_wr_mover mbo_vr_sva #(
    .WIDTH($bits(mbo_pkg::mbo_data_err_t))
) u_derr_vr (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(wr_cpl_derr_valid),
    .ready(cpl_wr_derr_ready),
    .data (wr_cpl_derr)
);

bind mbo_wr_mover mbo_vr_sva #(
    .WIDTH($bits(mbo_pkg::mbo_err_rec_t))
) u_err_vr (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(wr_err_valid),
    .ready(err_wr_ready),
    .data (wr_err_record)
);
