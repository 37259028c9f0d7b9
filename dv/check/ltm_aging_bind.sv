// Aging checker of half 0 on the top, where the popped descriptors are visible
bind ltm_top ltm_aging_check u_aging_check (
    .clk       (clk),
    .rst_n     (rst_n),
    .now       (age[0].now),
    .age_tick  (sched_cfg.age_tick),
    .age_limit (sched_cfg.age_limit),
    .commit    (sched_cfg.commit),
    .head_ts   (age[0].head_ts),
    .head_ok   (age[0].head_ok),
    .due       (age[0].due),
    .pop_valid (queue[0].pop_valid),
    .pop_queue (queue[0].pop_queue),
    .done_valid(queue[0].done_valid),
    .done_queue(queue[0].done_queue),
    .done_ts   (queue[0].done_desc.timestamp),
    .done_tier (queue[0].done_tier),
    .empty     (queue[0].empty),
    .inflight  (egress[0].inflight),
    .age_event (cfg[0].age_event)
);
