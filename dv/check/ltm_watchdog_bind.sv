// Checker on the pause-storm watchdog
bind ltm_watchdog ltm_watchdog_check u_watchdog_check (
    .clk        (clk),
    .rst_n      (rst_n),
    .rx_pause   (rx_pause),
    .pop_valid  (pop_valid),
    .pop_queue  (pop_queue),
    .empty      (empty),
    .lossless   (thresh.lossless),
    .timeout    (wd.timeout),
    .restore    (wd.restore),
    .commit     (wd.commit),
    .storm      (wd.storm),
    .storm_event(wd.storm_event)
);
