// Command parser checker binds

bind mbo_cmd_parse mbo_cmd_parse_sva #(
    .NUM_FUNCS   (NUM_FUNCS),
    .IO_TAG_COUNT(IO_TAG_COUNT)
) u_mbo_cmd_parse_sva (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .fetch_parse_sqe_valid     (fetch_parse_sqe_valid),
    .parse_fetch_sqe_ready     (parse_fetch_sqe_ready),
    .parse_arb_entry_done_valid(parse_arb_entry_done_valid),
    .parse_all_io_free         (parse_all_io_free),
    .parse_all_admin_free      (parse_all_admin_free),
    .cmd_valid                 (cmd_valid),
    .cmd_ready                 (cmd_ready),
    .cmd                       (cmd),
    .mbx_valid                 (mbx_valid),
    .mbx_ready                 (mbx_ready),
    .mbx                       (mbx),
    .parse_walk_reg_valid      (parse_walk_reg_valid),
    .walk_parse_reg_ready      (walk_parse_reg_ready),
    .parse_walk_reg            (parse_walk_reg),
    .parse_rd_release_valid    (parse_rd_release_valid),
    .rd_parse_release_ready    (rd_parse_release_ready),
    .parse_rd_release          (parse_rd_release),
    .cpl_parse_claim_valid     (cpl_parse_claim_valid),
    .cpl_parse_claim_tag       (cpl_parse_claim_tag),
    .parse_cpl_claim_rsp_valid (parse_cpl_claim_rsp_valid),
    .parse_cpl_claim_rsp       (parse_cpl_claim_rsp),
    .cpl_parse_free_valid      (cpl_parse_free_valid),
    .parse_cpl_free_ready      (parse_cpl_free_ready),
    .cpl_parse_free_tag        (cpl_parse_free_tag),
    .parse_err_valid           (parse_err_valid),
    .err_parse_ready           (err_parse_ready),
    .parse_err_record          (parse_err_record),
    .alloc_s5                  (valid_s5 && take_s5),
    .alloc_tag_s5              (tag_s5),
    .alloc_ready_s5            (u_tags.alloc_ready_s5),
    .alloc_pick_match_s5       (u_tags.alloc_pick_match_s5),
    .disp_push                 (valid_s5 && !stage_s5.entry.failed),
    .disp_in_ready             (u_dispatch.disp_in_ready),
    .ctrl_all_fn_state         (ctrl_all_fn_state),
    .alloc_fn_s5               (stage_s5.entry.fn),
    .alloc_epoch_s5            (stage_s5.entry.epoch),
    .tag_stale                 (u_tags.tag_stale),
    .front_free_valid          (front_free_valid),
    .front_free_tag            (front_free.tag),
    .main_release              (u_dispatch.rel_fire),
    .main_release_fn           (u_dispatch.rel_main_fn),
    .main_release_epoch        (u_dispatch.rel_main_epoch),
    .held_release              ((u_dispatch.held_rel_request && u_dispatch.held_rel_grant)
        || (u_dispatch.held_err_request && u_dispatch.held_err_grant)),
    .held_release_fn           (u_dispatch.u_held.entry_s1.fn),
    .held_release_epoch        (u_dispatch.u_held.entry_s1.epoch)
);

bind mbo_cmd_parse_queue mbo_cmd_parse_queue_sva #(
    .DEPTH(DEPTH)
) u_mbo_cmd_parse_queue_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .fn_epoch    (fn_epoch),
    .in_valid    (in_valid),
    .in_ready    (in_ready),
    .head_valid  (head_valid),
    .head_pop    (head_pop),
    .drain_done  (drain_done),
    .drain_slot  (drain_slot),
    .read_pointer(read_pointer),
    .slot_used   (slot_used),
    .slot_dead   (slot_dead),
    .drain_fn    (drain_fn),
    .drain_epoch (memory[drain_slot].epoch),
    .count       (count)
);

bind mbo_cmd_parse_dispatch mbo_cmd_parse_dispatch_sva u_mbo_cmd_parse_dispatch_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .err_request (err_request),
    .err_fire    (err_request & err_grant),
    .reg_request (reg_request),
    .reg_fire    ({reg_fire && reg_owner, reg_fire && !reg_owner}),
    .free_request(free_request),
    .free_fire   (free_request & free_grant),
    .rd_request  (rd_request),
    .rd_fire     (rd_request & rel_grant)
);
