// Interrupt block checker binds

bind mbo_intr mbo_intr_sva u_mbo_intr_sva (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .regs_intr_bar_valid    (regs_intr_bar_valid),
    .intr_regs_bar_ready    (intr_regs_bar_ready),
    .intr_regs_bar_rsp_valid(intr_regs_bar_rsp_valid),
    .intr_hport_aw_valid    (intr_hport_aw_valid),
    .intr_hport_aw          (intr_hport_aw),
    .intr_hport_w_valid     (intr_hport_w_valid),
    .intr_hport_w           (intr_hport_w),
    .hport_intr_b_valid     (hport_intr_b_valid),
    .hport_intr_b           (hport_intr_b),
    .id_busy                (u_msg.id_busy),
    .reserved               (u_msg.reserved),
    .err_count              (u_msg.err_count),
    .send_valid             (u_msg.send_valid),
    .aw_ready               (u_msg.aw_room),
    .w_ready                (u_msg.w_room),
    .coalesce_valid_s1      (u_coalesce.valid_s1),
    .coalesce_valid_s2      (u_coalesce.valid_s2),
    .coalesce_vector_s1     (9'(u_coalesce.op_s1.vector)),
    .coalesce_vector_s2     (9'(u_coalesce.op_s2.vector)),
    .due_valid              (u_coalesce.due_valid),
    .due_stopped            (u_coalesce.fn_stopped[u_coalesce.op_s2.fn]),
    .message_start          (scan_send),
    .message_fn_state       (ctrl_all_fn_state[scan_fn])
);

bind mbo_intr mbo_vr_sva #(
    .WIDTH($bits(mbo_pkg::mbo_ax_t))
) u_aw_vr (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(intr_hport_aw_valid),
    .ready(hport_intr_aw_ready),
    .data (intr_hport_aw)
);

bind mbo_intr mbo_vr_sva #(
    .WIDTH($bits(mbo_pkg::mbo_w_t))
) u_w_vr (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(intr_hport_w_valid),
    .ready(hport_intr_w_ready),
    .data (intr_hport_w)
);

bind mbo_intr mbo_vr_sva #(
    .WIDTH($bits(mbo_pkg::mbo_err_rec_t))
) u_err_vr (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(intr_err_valid),
    .ready(err_intr_ready),
    .data (intr_err_record)
);
