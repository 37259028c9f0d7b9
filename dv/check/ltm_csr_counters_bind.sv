// Checker on the per-queue counters
bind ltm_csr_counters ltm_csr_counters_check #(
    .PKTS_W      (PKTS_W),
    .OTHER_W     (OTHER_W),
    .ENQ_BYTES_W (ENQ_BYTES_W),
    .DROP_BYTES_W(DROP_BYTES_W)
) u_counters_check (
    .clk        (clk),
    .rst_n      (rst_n),
    .dec_valid  (qevent.dec_valid),
    .dec_class  (qevent.dec_class),
    .dec_kept   (qevent.dec_kept),
    .dec_dropped(qevent.dec_dropped),
    .dec_cause  (qevent.dec_cause),
    .dec_len    (qevent.dec_len),
    .dec_ce     (qevent.dec_ce),
    .fail_valid (qevent.fail_valid),
    .fail_class (qevent.fail_class),
    .fail_ports (qevent.fail_ports),
    .fail_len   (qevent.fail_len),
    .pop_valid  (queue.pop_valid),
    .pop_queue  (queue.pop_queue),
    .pop_tier   (queue.pop_tier),
    .done_valid (queue.done_valid),
    .done_queue (queue.done_queue),
    .done_len   (queue.done_desc.len),
    .done_tier  (queue.done_tier),
    .storm      (storm),
    .fold_queue (fold_queue),
    .wr_en      (s2_valid),
    .wr_addr    (s2_queue),
    .wr_data    (ROW_W'(sum))
);
