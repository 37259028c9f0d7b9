// Aging checker on the top, where the popped descriptors are visible
bind ltm_top ltm_aging_check u_aging_check (
    .clk       (clk),
    .rst_n     (rst_n),
    .now       (age.now),
    .age_tick  (sched_cfg.age_tick),
    .age_limit (sched_cfg.age_limit),
    .commit    (sched_cfg.commit),
    .head_ts   (age.head_ts),
    .head_ok   (age.head_ok),
    .due       (age.due),
    .pop_valid (queue.pop_valid),
    .pop_queue (queue.pop_queue),
    .done_valid(queue.done_valid),
    .done_queue(queue.done_queue),
    .done_ts   (queue.done_desc.timestamp),
    .done_tier (queue.done_tier),
    .empty     (queue.empty),
    .inflight  (egress.inflight),
    .age_event (cfg.age_event)
);
