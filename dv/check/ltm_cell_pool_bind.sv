// Checkers of the cell pointer manager
bind ltm_cell_pool ltm_cell_pool_check u_cell_pool_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .alloc_valid  (alloc_valid),
    .alloc_ready  (alloc_ready),
    .alloc_cell   (alloc_cell),
    .rel_valid    (rel_valid),
    .init_done    (init_done),
    .rel_early    (rel_early),
    .pool_empty   (cfg.pool_empty),
    .free_count   (cfg.free_count),
    .drop_valid   (drop_valid),
    .drop_ready   (drop_ready),
    .drop_cell    (drop_rel_ptr),
    .drop_tag     (drop_rel_tag),
    .drop_charged (drop_rel_charged),
    .maint_valid  (maint_valid),
    .maint_ready  (maint_ready),
    .maint_cell   (maint_rel_ptr),
    .maint_tag    (maint_rel_tag),
    .maint_charged(maint_rel_charged),
    .lane_valid   (lane_valid),
    .lane_counted (lane_counted),
    .free_valid   (free_valid),
    .free_cell    (free_cell)
);

bind ltm_free_list ltm_free_list_check #(
    .WIDTH (WIDTH),
    .COUNT (COUNT),
    .PUSHES(PUSHES),
    .POPS  (POPS)
) u_free_list_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .push_valid    (push_valid),
    .push_entry    (push_entry),
    .pop_valid     (pop_valid),
    .pop_ready     (pop_ready),
    .pop_entry     (pop_entry),
    .free_count    (free_count),
    .prefetch      (prefetch),
    .prefetch_head (prefetch_head),
    .prefetch_level(prefetch_level),
    .spill         (spill),
    .spill_head    (spill_head),
    .spill_level   (spill_level),
    .spill_write   (spill_write),
    .spill_word    (spill_word),
    .ram_words     (ram_words),
    .fresh_word    (fresh_word),
    .refill_valid  (refill_valid),
    .refill_fresh  (refill_fresh),
    .refill_entry  (refill_entry)
);

bind ltm_release_count ltm_release_count_check u_release_count_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .swept       (swept),
    .in_valid    (in_valid),
    .in_counted  (in_counted),
    .update_read (update_read),
    .update_addr (update_addr),
    .count_sum   (count_sum),
    .update_limit(update_limit),
    .complete    (complete)
);
