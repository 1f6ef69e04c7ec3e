// Host read mover checker binds

bind mbo_rd_mover mbo_rd_mover_sva #(
    .SLOTS(NUM_SLOTS),
    .TAGS (NUM_TAGS)
) u_mbo_rd_mover_sva (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .parse_rd_release_valid (parse_rd_release_valid),
    .rd_parse_release_ready (rd_parse_release_ready),
    .parse_rd_release       (parse_rd_release),
    .rd_walk_req_valid      (rd_walk_req_valid),
    .walk_rd_req_ready      (walk_rd_req_ready),
    .rd_walk_req            (rd_walk_req),
    .walk_rd_rsp_valid      (walk_rd_rsp_valid),
    .walk_rd_rsp            (walk_rd_rsp),
    .rd_hport_ar_valid      (rd_hport_ar_valid),
    .hport_rd_ar_ready      (hport_rd_ar_ready),
    .rd_hport_ar            (rd_hport_ar),
    .hport_rd_r_valid       (hport_rd_r_valid),
    .hport_rd_r             (hport_rd_r),
    .h2d_tvalid             (h2d_tvalid),
    .h2d_tready             (h2d_tready),
    .h2d_tdata              (h2d_tdata),
    .h2d_tkeep              (h2d_tkeep),
    .h2d_tlast              (h2d_tlast),
    .h2d_tid                (h2d_tid),
    .h2d_tuser              (h2d_tuser),
    .cpl_rd_close_valid     (cpl_rd_close_valid),
    .rd_cpl_close_ready     (rd_cpl_close_ready),
    .cpl_rd_close           (cpl_rd_close),
    .rd_cpl_close_done_valid(rd_cpl_close_done_valid),
    .rd_cpl_close_done      (rd_cpl_close_done),
    .rd_cpl_derr_valid      (rd_cpl_derr_valid),
    .cpl_rd_derr_ready      (cpl_rd_derr_ready),
    .rd_cpl_derr            (rd_cpl_derr),
    .rd_err_valid           (rd_err_valid),
    .err_rd_ready           (err_rd_ready),
    .rd_err_record          (rd_err_record),
    .err_rd_taken_valid     (err_rd_taken_valid),
    .err_rd_taken           (err_rd_taken)
);

bind mbo_rd_mover_req mbo_rd_mover_req_sva #(
    .SLOTS(SLOTS)
) u_mbo_rd_mover_req_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .rd_walk_req_valid    (rd_walk_req_valid),
    .walk_rd_req_ready    (walk_rd_req_ready),
    .slot_req_used        (slot_req_used),
    .req_inflight         (req_inflight),
    .track_in_ready       (track_in_ready),
    .track_valid          (track_valid),
    .slot_req_rsp_valid_s1(slot_req_rsp_valid_s1)
);

bind mbo_rd_mover_slot mbo_rd_mover_slot_sva #(
    .SLOTS(SLOTS)
) u_mbo_rd_mover_slot_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .r_valid_s1      (r_valid_s1),
    .r_slot_s1       (r_slot_s1),
    .slot_done       (slot_done),
    .read_s1         (read_s1),
    .ar_in_ready     (ar_in_ready),
    .slot_used       (slot_used),
    .head_ptr        (head_ptr),
    .head_entry_match(head_s0 == slot_entry[head_ptr]),
    .head_state_match(head_done_s0 == slot_done[head_ptr] &&
                      head_read_error_s0 == slot_read_error[head_ptr] &&
                      head_dropped_s0 == slot_dropped[head_ptr]),
    .head_beat_match (head_beat_s0 == head_s0.first_beat + drain_slot_entry_beat)
);

bind mbo_rd_mover_ar mbo_rd_mover_ar_sva u_mbo_rd_mover_ar_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .push_valid       (push_valid),
    .push_ready       (push_ready),
    .count            (count),
    .rd_hport_ar_valid(rd_hport_ar_valid),
    .hport_rd_ar_ready(hport_rd_ar_ready),
    .drop_valid       (drop_valid),
    .head_kill        (head_kill),
    .head_offered     (head_offered),
    .stop_valid       (stop_valid),
    .stop_tag         (stop_tag),
    .cut_valid        (cut_valid),
    .cut_tag          (cut_tag),
    .push_tag         (push_entry.tag),
    .head_tag         (entry[read_ptr].tag)
);

bind mbo_rd_mover_drain mbo_rd_mover_drain_sva u_mbo_rd_mover_drain_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .host_step(host_step_s0),
    .head_tag (head_s0.tag),
    .cmd_tag  (cmd_tag)
);

bind mbo_rd_mover_out mbo_rd_mover_out_sva u_mbo_rd_mover_out_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .out_push    (item_d2.valid && item_d2.emits),
    .out_in_ready(out_in_ready)
);
