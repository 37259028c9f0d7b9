// Checker on the queue link manager
bind ltm_queue_link ltm_queue_link_check #(
    .COUNT_W(COUNT_W)
) u_queue_link_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .link_valid    (link.link_valid),
    .link_cell     (link.link_cell),
    .link_next     (link.link_next),
    .link_app_valid(link.app_valid),
    .link_app_queue(link.app_queue),
    .link_app_node (link.app_node),
    .link_app_desc (link.app_desc),
    .pop_valid     (queue.pop_valid),
    .pop_queue     (queue.pop_queue),
    .pop_tier      (queue.pop_tier),
    .done_valid    (queue.done_valid),
    .done_queue    (queue.done_queue),
    .done_node     (queue.done_node),
    .done_desc     (queue.done_desc),
    .done_tier     (queue.done_tier),
    .app_valid     (queue.app_valid),
    .app_queue     (queue.app_queue),
    .empty         (queue.empty),
    .rd_valid      (cell_link.rd_valid),
    .rd_cell       (cell_link.rd_cell),
    .count         (count),
    .read_valid    (read_valid),
    .read_node     (read_node),
    .write_valid   (write_valid),
    .write_node    (write_node),
    .fill_valid    (fill_valid),
    .fill_queue    (fill_queue)
);
