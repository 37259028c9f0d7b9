// Bound on the walkers' counted releases, from the top's ports and the cell pool's hold
bind ltm_top ltm_maint_wait_check u_maint_wait_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .init_done     (init_done),
    .egr_valid     (egr_valid),
    .rel_valid     (rel_valid),
    .egr_tag       (egr_tag),
    .rel_tag       (rel_tag),
    .maint_held    (u_cell_pool.maint_held),
    .grant_maint   (u_cell_pool.grant_maint),
    .maint_blocked (u_cell_pool.maint_blocked),
    .egress_counted(u_cell_pool.egress_counted),
    .mcast_hold    (u_cell_pool.mcast_hold)
);
