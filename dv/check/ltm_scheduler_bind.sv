// Checker binds for the egress scheduler and its DWRR block
bind ltm_scheduler ltm_scheduler_check #(
    .HALF(HALF)
) u_scheduler_check (
    .clk       (clk),
    .rst_n     (rst_n),
    .slot_valid(slot.slot_valid),
    .slot_port (slot.slot_port),
    .pop_valid (queue.pop_valid),
    .pop_queue (queue.pop_queue),
    .pop_tier  (queue.pop_tier),
    .done_valid(queue.done_valid),
    .done_queue(queue.done_queue),
    .done_tier (queue.done_tier),
    .app_valid (queue.app_valid),
    .app_queue (queue.app_queue),
    .up        (port.up),
    .drain     (egress.drain),
    .paused    (pause_q),
    .has_packet(has_packet),
    .one_packet(one_packet),
    .packets   (packets),
    .inflight  (egress.inflight),
    .strict    (strict_q),
    .guar_ok   (guar_ok),
    .queue_open(queue_open),
    .port_open (port_open),
    .due       (age.due)
);

bind ltm_sched_dwrr ltm_sched_dwrr_check #(
    .PORTS    (PORTS),
    .DEFICIT_W(DEFICIT_W)
) u_dwrr_check (
    .clk     (clk),
    .rst_n   (rst_n),
    .empty   (empty),
    .grant   (grant),
    .credit  (credit),
    .eligible(eligible),
    .settle  (settle),
    .deficit (deficit)
);
