// Cover points of the test plan, bound beside the checkers
// Each half and lane of the two-lane build is connected by its own element
`ifdef LTM_TWO_LANE
bind ltm_top ltm_top_cover u_top_cover (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_valid(alloc_valid),
    .alloc_ready(alloc_ready),
    .enq_valid(enq_valid),
    .enq_ready(enq_ready),
    .egr_valid(egr_valid),
    .egr_eop(egr_eop),
    .egr_len(egr_len),
    .egr_credit(egr_credit),
    .rel_valid(rel_valid),
    .rel_cell(rel_cell),
    .pfc_xoff(pfc_xoff),
    .pfc_send(pfc_send),
    .rx_pause(rx_pause),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq),
    .init_done(init_done),
    .pop_valid({queue[1].pop_valid, queue[0].pop_valid}),
    .pop_queue({queue[1].pop_queue, queue[0].pop_queue}),
    .pop_tier({queue[1].pop_tier, queue[0].pop_tier}),
    .done_valid({queue[1].done_valid, queue[0].done_valid}),
    .done_queue({queue[1].done_queue, queue[0].done_queue}),
    .done_mcast({queue[1].done_desc.mcast, queue[0].done_desc.mcast}),
    .done_tier({queue[1].done_tier, queue[0].done_tier}),
    .app_valid({queue[1].app_valid, queue[0].app_valid}),
    .app_queue({queue[1].app_queue, queue[0].app_queue}),
    .empty(queue[0].empty & queue[1].empty),
    .mode(cfg[MERGED].mode),
    .flush_done(cfg[MERGED].flush_done),
    .flush_valid(cfg[MERGED].flush_valid),
    .flush_queue(cfg[MERGED].flush_queue),
    .pool_empty(cfg[MERGED].pool_empty),
    .rel_early(cfg[MERGED].rel_early),
    .credit_over(cfg[MERGED].credit_over),
    .credit_early(cfg[MERGED].credit_early),
    .age_event(cfg[MERGED].age_event),
    .thresh_commit(thresh.commit),
    .port_up(port[MERGED].up),
    .repl_idle(port[MERGED].repl_idle),
    .slot_valid({slot[1].slot_valid, slot[0].slot_valid}),
    .slot_port({slot[1].slot_port, slot[0].slot_port}),
    .credit_ok({slot[1].credit_ok, slot[0].credit_ok}),
    .slot_committed({
      egress[1].committed[slot[1].slot_port], egress[0].committed[slot[0].slot_port]
    }),
    .due(age[0].due | age[1].due),
    .storm(wd.storm),
    .storm_event(wd.storm_event),
    .arr_valid(pfc.arr_valid),
    .arr_shared(pfc.arr_shared),
    .arr_headroom(pfc.arr_headroom),
    .arr_limit(pfc.arr_limit),
    .arr_ids(pfc.arr_ids),
    .arr_id_room(pfc.arr_id_room),
    .arr_id_headroom(pfc.arr_id_headroom),
    .dec_valid({qevent[1].dec_valid, qevent[0].dec_valid}),
    .dec_kept({qevent[1].dec_kept, qevent[0].dec_kept}),
    .dec_threshold({qevent[1].dec_threshold, qevent[0].dec_threshold}),
    .dec_lossless({qevent[1].dec_lossless, qevent[0].dec_lossless}),
    .dec_stream({qevent[1].dec_stream, qevent[0].dec_stream}),
    .dec_down({qevent[1].dec_down, qevent[0].dec_down}),
    .dec_storm({qevent[1].dec_storm, qevent[0].dec_storm}),
    .fail_valid({qevent[1].fail_valid, qevent[0].fail_valid}),
    .adm_event(cfg[MERGED].adm_event),
    .adm_app_valid({adm_link[1].app_valid, adm_link[0].app_valid}),
    .adm_app_mask({adm_link[1].app_mask, adm_link[0].app_mask}),
    .link_app_valid({link[1].app_valid, link[0].app_valid}),
    .link_app_queue({link[1].app_queue, link[0].app_queue}),
    .available(replica.available),
    .side_empty({g_lane[1].u_mc_replicator.side_empty, g_lane[0].u_mc_replicator.side_empty}),
    .side_pop({g_lane[1].u_mc_replicator.side_pop, g_lane[0].u_mc_replicator.side_pop}),
    .side_bypass({g_lane[1].u_mc_replicator.side_bypass, g_lane[0].u_mc_replicator.side_bypass}),
    .ram_read({g_lane[1].u_mc_replicator.ram_read, g_lane[0].u_mc_replicator.ram_read}),
    .ram_write({g_lane[1].u_mc_replicator.ram_write, g_lane[0].u_mc_replicator.ram_write}),
    .ram_count({g_lane[1].u_mc_replicator.ram_count, g_lane[0].u_mc_replicator.ram_count}),
    .queue_count('{g_half[0].u_queue_link.lane_count, g_half[1].u_queue_link.lane_count}),
    .fill_valid({g_half[1].u_queue_link.lane_fill_valid, g_half[0].u_queue_link.lane_fill_valid}),
    .fill_queue('{g_half[0].u_queue_link.lane_fill_queue, g_half[1].u_queue_link.lane_fill_queue}),
    .has_packet({g_half[1].u_scheduler.has_packet, g_half[0].u_scheduler.has_packet}),
    .queue_open({g_half[1].u_scheduler.queue_open, g_half[0].u_scheduler.queue_open}),
    .port_open({g_half[1].u_scheduler.port_open, g_half[0].u_scheduler.port_open}),
    .egress_free_mcast({
      u_cell_pool.u_release_count.free_tag[1].mcast, u_cell_pool.u_release_count.free_tag[0].mcast
    }),
    .g_headroom(u_admission.u_counters.g_headroom),
    .egress_lane_valid(u_cell_pool.lane_valid[LANES-1:0]),
    .egress_lane_counted(u_cell_pool.lane_counted[LANES-1:0]),
    .free_valid(u_cell_pool.free_valid),
    .egr_tag(egr_tag),
    .mcast_hold(u_cell_pool.mcast_hold),
    .grant_maint(u_cell_pool.grant_maint)
);
`else
bind ltm_top ltm_top_cover u_top_cover (
    .clk                (clk),
    .rst_n              (rst_n),
    .alloc_valid        (alloc_valid),
    .alloc_ready        (alloc_ready),
    .enq_valid          (enq_valid),
    .enq_ready          (enq_ready),
    .egr_valid          (egr_valid),
    .egr_eop            (egr_eop),
    .egr_len            (egr_len),
    .egr_credit         (egr_credit),
    .rel_valid          (rel_valid),
    .rel_cell           (rel_cell),
    .pfc_xoff           (pfc_xoff),
    .pfc_send           (pfc_send),
    .rx_pause           (rx_pause),
    .pready             (pready),
    .pslverr            (pslverr),
    .irq                (irq),
    .init_done          (init_done),
    .pop_valid          (queue[0].pop_valid),
    .pop_queue          (queue[0].pop_queue),
    .pop_tier           (queue[0].pop_tier),
    .done_valid         (queue[0].done_valid),
    .done_queue         (queue[0].done_queue),
    .done_mcast         (queue[0].done_desc.mcast),
    .done_tier          (queue[0].done_tier),
    .app_valid          (queue[0].app_valid),
    .app_queue          (queue[0].app_queue),
    .empty              (queue[0].empty),
    .mode               (cfg[MERGED].mode),
    .flush_done         (cfg[MERGED].flush_done),
    .flush_valid        (cfg[MERGED].flush_valid),
    .flush_queue        (cfg[MERGED].flush_queue),
    .pool_empty         (cfg[MERGED].pool_empty),
    .rel_early          (cfg[MERGED].rel_early),
    .credit_over        (cfg[MERGED].credit_over),
    .credit_early       (cfg[MERGED].credit_early),
    .age_event          (cfg[MERGED].age_event),
    .thresh_commit      (thresh.commit),
    .port_up            (port[MERGED].up),
    .repl_idle          (port[MERGED].repl_idle),
    .slot_valid         (slot[0].slot_valid),
    .slot_port          (slot[0].slot_port),
    .credit_ok          (slot[0].credit_ok),
    .slot_committed     (egress[0].committed[slot[0].slot_port]),
    .due                (age[0].due),
    .storm              (wd.storm),
    .storm_event        (wd.storm_event),
    .arr_valid          (pfc.arr_valid),
    .arr_shared         (pfc.arr_shared),
    .arr_headroom       (pfc.arr_headroom),
    .arr_limit          (pfc.arr_limit),
    .arr_ids            (pfc.arr_ids),
    .arr_id_room        (pfc.arr_id_room),
    .arr_id_headroom    (pfc.arr_id_headroom),
    .dec_valid          (qevent[0].dec_valid),
    .dec_kept           (qevent[0].dec_kept),
    .dec_threshold      (qevent[0].dec_threshold),
    .dec_lossless       (qevent[0].dec_lossless),
    .dec_stream         (qevent[0].dec_stream),
    .dec_down           (qevent[0].dec_down),
    .dec_storm          (qevent[0].dec_storm),
    .fail_valid         (qevent[0].fail_valid),
    .adm_event          (cfg[MERGED].adm_event),
    .adm_app_valid      (adm_link[0].app_valid),
    .adm_app_mask       (adm_link[0].app_mask),
    .link_app_valid     (link[0].app_valid),
    .link_app_queue     (link[0].app_queue),
    .available          (replica.available),
    .side_empty         (g_lane[0].u_mc_replicator.side_empty),
    .side_pop           (g_lane[0].u_mc_replicator.side_pop),
    .side_bypass        (g_lane[0].u_mc_replicator.side_bypass),
    .ram_read           (g_lane[0].u_mc_replicator.ram_read),
    .ram_write          (g_lane[0].u_mc_replicator.ram_write),
    .ram_count          (g_lane[0].u_mc_replicator.ram_count),
    .queue_count        ('{g_half[0].u_queue_link.lane_count}),
    .fill_valid         (g_half[0].u_queue_link.lane_fill_valid),
    .fill_queue         ('{g_half[0].u_queue_link.lane_fill_queue}),
    .has_packet         (g_half[0].u_scheduler.has_packet),
    .queue_open         (g_half[0].u_scheduler.queue_open),
    .port_open          (g_half[0].u_scheduler.port_open),
    .egress_free_mcast  (u_cell_pool.u_release_count.free_tag[0].mcast),
    .g_headroom         (u_admission.u_counters.g_headroom),
    .egress_lane_valid  (u_cell_pool.lane_valid[LANES-1:0]),
    .egress_lane_counted(u_cell_pool.lane_counted[LANES-1:0]),
    .free_valid         (u_cell_pool.free_valid),
    .egr_tag            (egr_tag),
    .mcast_hold         (u_cell_pool.mcast_hold),
    .grant_maint        (u_cell_pool.grant_maint)
);
`endif

// Admission's decision stage, one instance per lane with that lane's stages. Lane 1's
// instance takes LANE 1, so its points are counted apart from lane 0's. A lane's departures
// are its egress release lane and its internal one.
`define LTM_ADM_LANE_COVER(LANE_INDEX, NAME) \
bind ltm_admission ltm_adm_cover #( \
    .LANE(LANE_INDEX) \
) NAME ( \
    .clk               (clk), \
    .rst_n             (rst_n), \
    .commit            (commit), \
    .beat_valid        (lane_s2_valid[LANE_INDEX]), \
    .beat_sop          (lane_s2[LANE_INDEX].beat.sop), \
    .drop_event        (lane_s2[LANE_INDEX].beat.drop_event), \
    .ports             (lane_s2[LANE_INDEX].beat.ports), \
    .down              (lane_s2[LANE_INDEX].beat.down), \
    .storm_ports       (lane_s2[LANE_INDEX].beat.ports & lane_s2[LANE_INDEX].storm), \
    .mcast             (lane_s2[LANE_INDEX].beat.mcast), \
    .lossless          (lane_s2[LANE_INDEX].beat.setting.lossless), \
    .fits              (decided[LANE_INDEX].fits), \
    .group_fits        (decided[LANE_INDEX].group_fits), \
    .queue_ok          (lane_s2[LANE_INDEX].queue_ok), \
    .replica_fits      (lane_s2[LANE_INDEX].replica_fits), \
    .ect               (lane_s2[LANE_INDEX].beat.ect), \
    .ecn               (lane_s2[LANE_INDEX].beat.setting.ecn), \
    .chances           (lane_s2[LANE_INDEX].chances), \
    .ecn_mark          (lane_s2[LANE_INDEX].ecn_mark), \
    .ecn_drop          (lane_s2[LANE_INDEX].ecn_drop), \
    .id_room           (id_room[LANE_INDEX]), \
    .id_headroom_room  (id_headroom_room[LANE_INDEX]), \
    .available         (u_pair.g_decide[LANE_INDEX].available), \
    .charge_valid      (lane_charge_valid[LANE_INDEX]), \
    .charge_ports      (lane_charge_ports[LANE_INDEX]), \
    .charge_headroom   (lane_charge_headroom[LANE_INDEX]), \
    .charge_resv       (lane_charge_resv[LANE_INDEX]), \
    .charge_over       (lane_charge_over[LANE_INDEX]), \
    .charge_ids        (lane_charge_ids[LANE_INDEX]), \
    .charge_id_headroom(lane_charge_id_headroom[LANE_INDEX]), \
    .reverse_valid     (lane_reverse_valid[LANE_INDEX]), \
    .reverse_group     (lane_reverse_group[LANE_INDEX]), \
    .reverse_ids       (lane_reverse_ids[LANE_INDEX]), \
    .fail_waiting      (failure_held[LANE_INDEX]), \
    .g_headroom        (u_counters.g_headroom), \
    .discharge_valid   ({discharge.valid[LANES+LANE_INDEX], discharge.valid[LANE_INDEX]}), \
    .egress_group      ({discharge.tag[LANE_INDEX].src_port, discharge.tag[LANE_INDEX].pri}), \
    .internal_group    ({discharge.tag[LANES+LANE_INDEX].src_port, \
                         discharge.tag[LANES+LANE_INDEX].pri}), \
    .thresh_commit     (thresh.commit) \
);

`LTM_ADM_LANE_COVER(0, u_adm_cover)
`ifdef LTM_TWO_LANE
`LTM_ADM_LANE_COVER(1, u_adm_cover_1)
`endif
`undef LTM_ADM_LANE_COVER
