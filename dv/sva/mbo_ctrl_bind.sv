// Controller checker bind

bind mbo_ctrl mbo_ctrl_sva #(
    .NUM_FUNCS(NUM_FUNCS)
) u_mbo_ctrl_sva (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .fwc_req_ready          (fwc_req_ready),
    .fwc_rsp_valid          (fwc_rsp_valid),
    .fwc_rsp_ready          (fwc_rsp_ready),
    .fwc_rsp                (fwc_rsp),
    .ctrl_regs_csts         (ctrl_regs_csts),
    .ctrl_all_fn_state      (ctrl_all_fn_state),
    .ctrl_all_cfg_wr_valid  (ctrl_all_cfg_wr_valid),
    .ctrl_qctx_op_valid     (ctrl_qctx_op_valid),
    .qctx_ctrl_op_ready     (qctx_ctrl_op_ready),
    .ctrl_qctx_op           (ctrl_qctx_op),
    .qctx_ctrl_op_done_valid(qctx_ctrl_op_done_valid),
    .ctrl_err_valid         (ctrl_err_valid),
    .err_ctrl_ready         (err_ctrl_ready),
    .ctrl_err_record        (ctrl_err_record),
    .op_issue               (op_issue),
    .op_waiting             (op_waiting),
    .port_owner             (port_owner),
    .cfg_flr_done           (cfg_flr_done)
);
