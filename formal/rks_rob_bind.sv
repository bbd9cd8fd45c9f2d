// ROB checker bound into every rks_rob of a simulation

bind rks_rob rks_rob_check u_rob_check (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .ds_uop_i  (ds_uop_i),
    .complete_i(complete_i),
    .squash_i  (squash_o),
    .commit_i  (commit_o),
    .walk_i    (walk_o),
    .active_i  (active_o),
    .live_o    (),
    .done_o    (),
    .tid_o     (),
    .preg_o    (),
    .held_o    (),
    .head_o    ()
);
