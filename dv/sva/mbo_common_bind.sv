// Common block checker binds

bind mbo_fifo mbo_fifo_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_mbo_fifo_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);

bind mbo_skid mbo_skid_sva #(
    .WIDTH(WIDTH)
) u_mbo_skid_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);

bind mbo_err_merge mbo_err_merge_sva #(
    .N_SRC       (N_SRC),
    .REC_W       (REC_W),
    .DEPTH       (DEPTH),
    .TAG_BIT     (TAG_BIT),
    .NO_DROP_MASK(NO_DROP_MASK)
) u_mbo_err_merge_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .src_valid        (src_valid),
    .src_ready        (src_ready),
    .src_record       (src_record),
    .src_drop         (src_drop),
    .out_valid        (out_valid),
    .out_ready        (out_ready),
    .out_record       (out_record),
    .taken_valid      (taken_valid),
    .taken_record     (taken_record),
    .overflow_count   (overflow_count),
    .merge_fifo_push  (merge_fifo_push),
    .merge_fifo_record(merge_fifo_record),
    .merge_fifo_count (merge_fifo_count),
    .hold_push        (hold_push),
    .hold_count       (hold_count)
);
