// Checkpoint checker bound into every rks_ckpt

bind rks_ckpt rks_ckpt_check u_ckpt_check (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (valid_q),
    .owner_i  (owner_q),
    .avail_i  (avail_q),
    .next_id_i(next_id_q)
);
