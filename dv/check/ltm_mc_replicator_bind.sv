// Checker binds of the multicast replicator and the replica id list
bind ltm_mc_replicator ltm_mc_replicator_check #(
    .LANE       (LANE),
    .SIDE_DEPTH (SIDE_DEPTH),
    .STAGE_DEPTH(STAGE_DEPTH)
) u_mc_replicator_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_link_valid (adm_link.link_valid),
    .in_link_cell  (adm_link.link_cell),
    .in_link_next  (adm_link.link_next),
    .in_app_valid  (adm_link.app_valid),
    .in_app_queue  (adm_link.app_queue),
    .in_app_node   (adm_link.app_node),
    .in_app_desc   (adm_link.app_desc),
    .in_app_mask   (adm_link.app_mask),
    .in_app_marks  (adm_link.app_marks),
    .out_link_valid(link.link_valid),
    .out_link_cell (link.link_cell),
    .out_link_next (link.link_next),
    .out_app_valid (link.app_valid),
    .out_app_queue (link.app_queue),
    .out_app_node  (link.app_node),
    .out_app_desc  (link.app_desc),
    .out_app_mask  (link.app_mask),
    .out_app_marks (link.app_marks),
    .side_empty    (side_empty),
    .side_pop      (side_pop),
    .side_bypass   (side_bypass),
    .stage_count   (stage_count),
    .read_pending  (read_pending),
    .ram_count     (ram_count),
    .ram_read      (ram_read),
    .ram_write     (ram_write),
    .read_addr     (read_addr),
    .write_addr    (write_addr),
    .id_valid      (id_valid),
    .id_offer      (take.id),
    .id_take       (take.take),
    .id_need       (take.need),
    .replica_go    (replica_go),
    .repl_idle     (port.repl_idle)
);

bind ltm_replica_ids ltm_replica_ids_check #(
    .REPLICA_COUNT_W(REPLICA_COUNT_W)
) u_replica_ids_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .available    (replica.available),
    .reserve_valid(replica.reserve_valid),
    .reserve_count(replica.reserve_count),
    .cancel_valid (replica.cancel_valid),
    .cancel_count (replica.cancel_count),
    .list_valid   (list_valid),
    .take_avail   (lane_avail),
    .take_id      (lane_id),
    .take_take    (lane_take),
    .take_need    (lane_need),
    .ret_valid    (ret_valid),
    .ret_id       (ret_id),
    .id_free_count(id_free_count)
);
