// Binds of the release and order checkers that the formal proofs share
bind ltm_cell_pool ltm_pool_release_check u_pool_release_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .init_done   (init_done),
    .rel_valid   (rel_valid),
    .rel_cell    (rel_cell),
    .lane_valid  (lane_valid),
    .lane_counted(lane_counted),
    .lane_cell   (lane_cell),
    .lane_tag    (lane_tag),
    .drop_held   (drop_held),
    .grant_drop  (grant_drop),
    .free_valid  (free_valid),
    .free_cell   (free_cell)
);

bind ltm_queue_link ltm_queue_order_check #(
    .HALF   (HALF),
    .COUNT_W(COUNT_W),
    .LOCAL_W(LOCAL_W)
) u_queue_order_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .link_app_valid(app_in),
    .link_app_queue(lane_link_queue),
    .link_app_node (lane_link_node),
    .link_app_desc (lane_link_desc),
    .pop_valid     (queue.pop_valid),
    .pop_queue     (queue.pop_queue),
    .done_valid    (queue.done_valid),
    .done_queue    (queue.done_queue),
    .done_node     (queue.done_node),
    .done_desc     (queue.done_desc),
    .done_lane     (queue.done_lane),
    .app_valid     (queue.app_valid),
    .app_queue     (queue.app_queue),
    .empty         (queue.empty),
    .count         (lane_count)
);
