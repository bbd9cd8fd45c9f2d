// Free list checker bound into every rks_free_list

bind rks_free_list rks_free_list_check #(
    .NUM_REGS (NUM_REGS),
    .NUM_FIXED(NUM_FIXED),
    .QUEUE_W  (QUEUE_CNT_W)
) u_free_check (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .bitmap_i (bitmap_q),
    .queue_i  (queue_q),
    .count_i  (count_q),
    .free_i   (free_q),
    .occ_i    (occ_q),
    .limit_i  (limit_q),
    .promise_i(promise_q)
);
