// Function count checker bind

bind mbo_fn_count mbo_fn_count_sva #(
    .NUM_FUNCS(NUM_FUNCS),
    .COUNT_W  (COUNT_W),
    .ADDS     (ADDS),
    .SUBS     (SUBS)
) u_mbo_fn_count_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .add_valid(add_valid),
    .add_fn   (add_fn),
    .sub_valid(sub_valid),
    .sub_fn   (sub_fn),
    .fn_count (fn_count)
);
