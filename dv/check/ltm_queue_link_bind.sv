// Checker on the queue link manager
bind ltm_queue_link ltm_queue_link_check #(
    .HALF   (HALF),
    .COUNT_W(COUNT_W),
    .LOCAL_W(LOCAL_W),
    .STAMP_W(STAMP_W)
) u_queue_link_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .link_valid    (lane_link_valid),
    .link_cell     (lane_link_cell),
    .link_next     (lane_link_next),
    .link_app_valid(app_in),
    .link_app_queue(lane_link_queue),
    .link_app_node (lane_link_node),
    .link_app_desc (lane_link_desc),
    .pop_valid     (queue.pop_valid),
    .pop_queue     (queue.pop_queue),
    .pop_tier      (queue.pop_tier),
    .pop_lane      (pop_lane),
    .done_valid    (queue.done_valid),
    .done_queue    (queue.done_queue),
    .done_node     (queue.done_node),
    .done_desc     (queue.done_desc),
    .done_tier     (queue.done_tier),
    .done_lane     (queue.done_lane),
    .app_valid     (queue.app_valid),
    .app_queue     (queue.app_queue),
    .empty         (queue.empty),
    .rd_valid      (cell_link.rd_valid),
    .rd_cell       (cell_link.rd_cell),
    .rd_lane       (cell_link.rd_lane),
    .app_stamp     (lane_app_stamp),
    .count         (lane_count),
    .head_stamp    (lane_head_stamp),
    .second_stamp  (lane_second_stamp),
    .read_valid    (lane_read_valid),
    .read_node     (lane_read_node),
    .write_valid   (lane_write_valid),
    .write_node    (lane_write_node),
    .fill_valid    (lane_fill_valid),
    .fill_queue    (lane_fill_queue)
);

// Pop order over both sub-queues, the counterpart of formal.queue.ordering_two
`ifdef LTM_TWO_LANE
bind ltm_queue_link ltm_queue_order_two_check #(
    .HALF   (HALF),
    .COUNT_W(COUNT_W),
    .STAMP_W(STAMP_W)
) u_queue_order_two_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .link_app_valid(app_in),
    .link_app_queue(lane_link_queue),
    .link_app_node (lane_link_node),
    .pop_valid     (queue.pop_valid),
    .pop_queue     (queue.pop_queue),
    .pop_lane      (pop_lane),
    .done_valid    (queue.done_valid),
    .done_queue    (queue.done_queue),
    .done_node     (queue.done_node),
    .done_lane     (queue.done_lane),
    .app_valid     (queue.app_valid),
    .app_queue     (queue.app_queue),
    .empty         (queue.empty),
    .count         (lane_count),
    .head_stamp    (lane_head_stamp)
);
`endif
