// Commit limit checker bound into ltm_scheduler
bind ltm_scheduler ltm_sched_commit_check #(
    .COMMIT_W(COMMIT_W)
) u_commit_check (
    .clk       (clk),
    .rst_n     (rst_n),
    .mode      (cfg.mode),
    .committed (egress.committed),
    .pop_valid (queue.pop_valid),
    .pop_queue (queue.pop_queue),
    .pop_tier  (queue.pop_tier),
    .done_valid(queue.done_valid),
    .done_queue(queue.done_queue),
    .done_tier (queue.done_tier),
    .done_len  (queue.done_desc.len)
);
