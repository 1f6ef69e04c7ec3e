// Register block checker binds

bind mbo_regs mbo_regs_sva #(
    .NUM_FUNCS   (NUM_FUNCS),
    .IOQ_PER_FUNC(IOQ_PER_FUNC),
    .B_DEPTH     (B_DEPTH),
    .R_DEPTH     (R_DEPTH)
) u_mbo_regs_sva (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .s_axil_bvalid          (s_axil_bvalid),
    .s_axil_bready          (s_axil_bready),
    .s_axil_bresp           (s_axil_bresp),
    .s_axil_rvalid          (s_axil_rvalid),
    .s_axil_rready          (s_axil_rready),
    .s_axil_rdata           (s_axil_rdata),
    .s_axil_rresp           (s_axil_rresp),
    .regs_ctrl_cc_evt_valid (regs_ctrl_cc_evt_valid),
    .ctrl_regs_cc_evt_ready (ctrl_regs_cc_evt_ready),
    .regs_ctrl_cc_evt       (regs_ctrl_cc_evt),
    .regs_qctx_commit_valid (regs_qctx_commit_valid),
    .qctx_regs_commit_ready (qctx_regs_commit_ready),
    .regs_qctx_commit       (regs_qctx_commit),
    .regs_intr_bar_valid    (regs_intr_bar_valid),
    .intr_regs_bar_ready    (intr_regs_bar_ready),
    .regs_intr_bar          (regs_intr_bar),
    .intr_regs_bar_rsp_valid(intr_regs_bar_rsp_valid),
    .regs_err_valid         (regs_err_valid),
    .err_regs_ready         (err_regs_ready),
    .regs_err_record        (regs_err_record),
    .bar_state              (u_window.bar_state),
    .wr_valid_s4            (wr_valid_s4),
    .b_fifo_ready           (b_fifo_ready),
    .rd_leave_s1            (rd_leave_s1),
    .r_fifo_ready           (r_fifo_ready),
    .wr_outstanding         (wr_outstanding),
    .rd_outstanding         (rd_outstanding)
);

bind mbo_regs_db mbo_regs_db_sva #(
    .NUM_QUEUES(NUM_QUEUES)
) u_mbo_regs_db_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .lookup_valid_s2  (lookup_valid_s2),
    .lookup_entry_s2  (lookup_entry_s2),
    .update_valid_s4  (update_valid_s4),
    .update_entry_s4  (update_entry_s4),
    .pending          (pending),
    .exists           (exists),
    .qinfo_valid      (qinfo_valid),
    .qinfo_entry      (qinfo_entry),
    .drain_valid_s2   (drain_valid_s2),
    .drain_entry_s2   (drain_entry_s2),
    .commit_push_s3   (commit_push_s3),
    .commit_fifo_ready(commit_fifo_ready)
);
