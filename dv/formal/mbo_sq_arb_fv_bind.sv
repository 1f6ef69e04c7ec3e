// Arbiter harness checker bind

bind mbo_sq_arb_fv mbo_sq_arb_fv_sva #(
    .NUM_FUNCS   (NUM_FUNCS),
    .IOQ_PER_FUNC(IOQ_PER_FUNC)
) u_mbo_sq_arb_fv_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .grant     (u_dut.grant),
    .win_gq    (u_dut.win_gq),
    .sq_ready  (sq_ready),
    .prio      (prio),
    .ams       (ams),
    .fn_state  (fn_state),
    .done_valid(done_valid),
    .done_gq   (done.gq)
);
