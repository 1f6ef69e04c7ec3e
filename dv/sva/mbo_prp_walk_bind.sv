// PRP walker checker bind

bind mbo_prp_walk mbo_prp_walk_sva #(
    .NUM_FUNCS     (NUM_FUNCS),
    .NUM_IO_TAGS   (NUM_IO_TAGS),
    .NUM_LIST_SLOTS(NUM_LIST_SLOTS)
) u_mbo_prp_walk_sva (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .parse_walk_reg_valid      (parse_walk_reg_valid),
    .walk_parse_reg_ready      (walk_parse_reg_ready),
    .parse_walk_reg            (parse_walk_reg),
    .walk_parse_release_valid  (walk_parse_release_valid),
    .walk_parse_release_error  (walk_parse_release_error),
    .walk_parse_release_code   (walk_parse_release_code),
    .walk_parse_slot_free_valid(walk_parse_slot_free_valid),
    .rd_walk_req_valid         (rd_walk_req_valid),
    .walk_rd_req_ready         (walk_rd_req_ready),
    .rd_walk_req               (rd_walk_req),
    .walk_rd_rsp_valid         (walk_rd_rsp_valid),
    .walk_rd_rsp               (walk_rd_rsp),
    .wr_walk_req_valid         (wr_walk_req_valid),
    .walk_wr_req_ready         (walk_wr_req_ready),
    .wr_walk_req               (wr_walk_req),
    .walk_wr_rsp_valid         (walk_wr_rsp_valid),
    .walk_wr_rsp               (walk_wr_rsp),
    .cpl_walk_close_valid      (cpl_walk_close_valid),
    .walk_cpl_close_ready      (walk_cpl_close_ready),
    .cpl_walk_close            (cpl_walk_close),
    .walk_cpl_derr_valid       (walk_cpl_derr_valid),
    .cpl_walk_derr_ready       (cpl_walk_derr_ready),
    .walk_cpl_derr             (walk_cpl_derr),
    .walk_hport_ar_valid       (walk_hport_ar_valid),
    .hport_walk_ar_ready       (hport_walk_ar_ready),
    .walk_hport_ar             (walk_hport_ar),
    .walk_err_valid            (walk_err_valid),
    .err_walk_ready            (err_walk_ready),
    .walk_err_record           (walk_err_record),
    .err_walk_taken_valid      (err_walk_taken_valid),
    .err_walk_taken            (err_walk_taken),
    .advance_s2                (advance_s2),
    .cursor_s2                 (state_s2.cursor),
    .finish_s2                 (state_s2.finish),
    .next_cursor_s2            (next_cursor_s2),
    .max_bytes_s2              (op_s2.max_bytes)
);

bind mbo_prp_list mbo_prp_list_sva u_mbo_prp_list_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .free_any        (free_any),
    .free_idle       (slots[free_index].reads == '0 && !issue_busy),
    .release_any     (release_any),
    .release_resident(slots[release_index].first_done && !slots[release_index].killed),
    .lookup_read     (lookup_read),
    .lookup_hit      (lookup_hit != '0),
    .fill_conflict   (fill_write && fill_bank == lookup_bank)
);

bind mbo_prp_list_issue mbo_prp_list_issue_sva u_mbo_prp_list_issue_sva (
    .clk(clk),
    .rst_n(rst_n),
    .issue_valid(issue_valid_s3),
    .issue_chain(issue_state_s3.chain_need),
    .issue_within    (32'(data_slots_s3) <= 32'(issue_state_s3.fetch_left) &&
                      32'(read_slots_s3) <= 32'(group_slots_s3)),
    .issue_reads_room(issue_state_s3.reads != '1)
);

bind mbo_prp_list_read mbo_prp_list_read_sva u_mbo_prp_list_read_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .issue_valid  (issue_valid),
    .issue_id_free(!reads[id_pick].valid),
    .beat_valid   (beat_valid_s1),
    .beat_expected(beat_read_s1.valid)
);
