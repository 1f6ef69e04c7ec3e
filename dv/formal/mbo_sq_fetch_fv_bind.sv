// Fetcher harness checker bind

bind mbo_sq_fetch_fv mbo_sq_fetch_fv_sva #(
    .QUEUE_ID_W  (QUEUE_ID_W),
    .NUMBER_W    (NUMBER_W),
    .WORD_W      (WORD_W),
    .SLOT_COUNT_W(SLOT_COUNT_W)
) u_mbo_sq_fetch_fv_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .sqe_pop     (sqe_pop),
    .watch_pop   (watch_pop),
    .sqe_gq      (sqe.gq),
    .sqe_data_gq (sqe_data_gq),
    .low_addr    (low_addr),
    .high_addr   (high_addr),
    .sqe_number  (sqe_number),
    .delivered   (delivered),
    .held        (held),
    .slots_used  (slots_total),
    .retire_pop  (retire_pop),
    .retire_valid(retire_valid),
    .retire_count(retire.count),
    .unretired   (unretired),
    .ar_valid    (ar_valid),
    .ar_admin    (ar_admin),
    .ar_on_shared(ar_slot == ID_SLOT_W'(INV_ADMIN_ID)),
    .ar_held     (ar_held),
    .shared_full (order_count >= ORDER_COUNT_W'(HID_READS)),
    .shared_room (shared_room),
    .admin_queued(admin_queued != '0)
);

bind mbo_sq_fetch_fv_inv mbo_sq_fetch_fv_inv_sva u_mbo_sq_fetch_fv_inv_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .check_need(check_need),
    .check_seen(check_seen),
    .check_due (check_due)
);
