// Checkers bound into admission and its stages
// The port checker, one instance per lane
`define LTM_ADM_LANE_CHECK(LANE_INDEX, NAME) \
bind ltm_admission ltm_admission_check #( \
    .LANE(LANE_INDEX) \
) NAME ( \
    .clk                    (clk), \
    .rst_n                  (rst_n), \
    .init_done              (cfg.init_done), \
    .enq_valid              (enq_valid[LANE_INDEX]), \
    .enq_ready              (enq_ready[LANE_INDEX]), \
    .enq_cell               (enq_cell[LANE_INDEX]), \
    .enq_sop                (enq_sop[LANE_INDEX]), \
    .enq_eop                (enq_eop[LANE_INDEX]), \
    .drop_valid             (lane_drop[LANE_INDEX].valid), \
    .drop_ready             (lane_drop[LANE_INDEX].ready), \
    .drop_ptr               (lane_drop[LANE_INDEX].ptr), \
    .drop_tag               (lane_drop[LANE_INDEX].tag), \
    .drop_charged           (lane_drop[LANE_INDEX].charged), \
    .chain_valid            (lane_chain[LANE_INDEX].valid), \
    .chain_ready            (lane_chain[LANE_INDEX].ready), \
    .chain_head             (lane_chain[LANE_INDEX].head), \
    .chain_cells            (lane_chain[LANE_INDEX].cells), \
    .chain_tag              (lane_chain[LANE_INDEX].tag), \
    .chain_lane             (lane_chain[LANE_INDEX].lane), \
    .chain_halves           (chain_halves[LANE_INDEX]), \
    .link_valid             (lane_link[LANE_INDEX].link_valid), \
    .link_cell              (lane_link[LANE_INDEX].link_cell), \
    .link_next              (lane_link[LANE_INDEX].link_next), \
    .app_valid              (lane_link[LANE_INDEX].app_valid), \
    .app_node               (lane_link[LANE_INDEX].app_node), \
    .app_desc               (lane_link[LANE_INDEX].app_desc), \
    .app_mask               (lane_link[LANE_INDEX].app_mask), \
    .app_marks              (lane_link[LANE_INDEX].app_marks), \
    .reserve_valid          (replica.reserve_valid[LANE_INDEX]), \
    .reserve_count          (replica.reserve_count[LANE_INDEX]), \
    .cancel_valid           (replica.cancel_valid[LANE_INDEX]), \
    .cancel_count           (replica.cancel_count[LANE_INDEX]), \
    .available              (replica.available), \
    .dec_valid              (lane_qevent[LANE_INDEX].dec_valid), \
    .dec_kept               (lane_qevent[LANE_INDEX].dec_kept), \
    .dec_threshold          (lane_qevent[LANE_INDEX].dec_threshold), \
    .dec_lossless           (lane_qevent[LANE_INDEX].dec_lossless), \
    .dec_stream             (lane_qevent[LANE_INDEX].dec_stream), \
    .dec_down               (lane_qevent[LANE_INDEX].dec_down), \
    .dec_storm              (lane_qevent[LANE_INDEX].dec_storm), \
    .dec_ce                 (lane_qevent[LANE_INDEX].dec_ce), \
    .decided_mask           (lane_s2[LANE_INDEX].beat.ports | lane_s2[LANE_INDEX].beat.down), \
    .decided_first          (lane_s2_valid[LANE_INDEX] && lane_s2[LANE_INDEX].beat.sop), \
    .fail_valid             (lane_qevent[LANE_INDEX].fail_valid), \
    .fail_ports             (lane_qevent[LANE_INDEX].fail_ports), \
    .commit                 (commit), \
    .charge_valid           (lane_charge_valid[LANE_INDEX]), \
    .charge_ports           (lane_charge_ports[LANE_INDEX]), \
    .charge_class           (lane_charge_class[LANE_INDEX]), \
    .mcast                  (lane_s2[LANE_INDEX].beat.mcast), \
    .mc_alpha               (lane_s2[LANE_INDEX].beat.mc_alpha), \
    .charge_headroom        (lane_charge_headroom[LANE_INDEX]), \
    .charge_resv            (lane_charge_resv[LANE_INDEX]), \
    .charge_over            (lane_charge_over[LANE_INDEX]), \
    .beat_checked           (lane_s2_valid[LANE_INDEX] && lane_s2[LANE_INDEX].beat.sop && \
                             lane_s2[LANE_INDEX].beat.drop_event == '0), \
    .beat_ect               (lane_s2[LANE_INDEX].beat.ect), \
    .beat_ports             (lane_s2[LANE_INDEX].beat.ports), \
    .ecn_mark               (lane_s2[LANE_INDEX].ecn_mark), \
    .ecn_drop               (lane_s2[LANE_INDEX].ecn_drop), \
    .chances                (lane_s2[LANE_INDEX].chances), \
    .ecn                    (lane_s2[LANE_INDEX].beat.setting.ecn), \
    .lossless               (lane_s2[LANE_INDEX].beat.setting.lossless), \
    .q_min                  (lane_s2[LANE_INDEX].beat.setting.q_min), \
    .q_alpha                (lane_s2[LANE_INDEX].beat.setting.q_alpha), \
    .g_alpha                (lane_s2[LANE_INDEX].beat.setting.g_alpha), \
    .g_headroom_size        (lane_s2[LANE_INDEX].beat.setting.g_headroom), \
    .egress_pool            (lane_s2[LANE_INDEX].beat.setting.egress_pool), \
    .ingress_pool           (lane_s2[LANE_INDEX].beat.setting.ingress_pool), \
    .charge_egress          (lane_charge_egress[LANE_INDEX]), \
    .q_resv_all             (u_counters.q_resv), \
    .q_shared_all           (u_counters.q_shared), \
    .g_shared_now           (u_counters.g_shared[lane_charge_group[LANE_INDEX]]), \
    .g_headroom_now         (u_counters.g_headroom[lane_charge_group[LANE_INDEX]]), \
    .egress_use             (u_counters.egress_total), \
    .ingress_use            (ingress_use), \
    .lfsr                   (lfsr), \
    .charge_group           (lane_charge_group[LANE_INDEX]), \
    .charge_ids             (lane_charge_ids[LANE_INDEX]), \
    .charge_id_headroom     (lane_charge_id_headroom[LANE_INDEX]), \
    .id_limit               (lane_s2[LANE_INDEX].beat.setting.id_limit), \
    .id_headroom_size       (lane_s2[LANE_INDEX].beat.setting.id_headroom), \
    .id_pool                (lane_s2[LANE_INDEX].beat.setting.id_pool), \
    .shared_ids             (u_ids.shared_ids), \
    .headroom_ids           (u_ids.headroom_ids), \
    .ids_used               (u_ids.pool_used), \
    .id_pop_valid           (u_ids.pop_valid), \
    .id_pop_group           (u_ids.pop_group), \
    .lane_enq_valid         (enq_valid), \
    .lane_enq_ready         (enq_ready), \
    .s2_ready               (s2_ready), \
    .lane_s2_valid          (lane_s2_valid), \
    .lane_s2                (lane_s2), \
    .lane_decided           (decided), \
    .lane_charge_valid      (lane_charge_valid), \
    .lane_charge_group      (lane_charge_group), \
    .lane_charge_resv       (lane_charge_resv), \
    .lane_charge_over       (lane_charge_over), \
    .lane_charge_ports      (lane_charge_ports), \
    .lane_charge_class      (lane_charge_class), \
    .lane_charge_headroom   (lane_charge_headroom), \
    .lane_charge_egress     (lane_charge_egress), \
    .lane_charge_ids        (lane_charge_ids), \
    .lane_charge_id_headroom(lane_charge_id_headroom), \
    .lane_event             (cfg.adm_event), \
    .lane_failure_held      (failure_held), \
    .lane_reverse_valid     (lane_reverse_valid), \
    .lane_reverse_group     (lane_reverse_group), \
    .lane_reverse_ids       (lane_reverse_ids), \
    .lane_reserve_valid     (replica.reserve_valid), \
    .lane_reserve_count     (replica.reserve_count) \
);

`LTM_ADM_LANE_CHECK(0, u_admission_check)
`ifdef LTM_TWO_LANE
`LTM_ADM_LANE_CHECK(1, u_admission_check_1)
`endif
`undef LTM_ADM_LANE_CHECK

bind ltm_adm_decide ltm_adm_decide_check u_decide_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .commit       (commit),
    .beat_sop     (beat_sop),
    .open         (open),
    .admitted     (admitted),
    .charge_valid (charge_valid),
    .reverse_valid(reverse_valid),
    .reverse_class(reverse_class),
    .reverse_class_sel(reverse_class_sel),
    .append       (append),
    .link_write   (more_admitted),
    .beats_next   (beats_next),
    .rec_cells    (rec_cells),
    .charge_over  (charge_over),
    .charge_resv  (charge_resv),
    .beat_cells   (beat_cells),
    .fail_waiting (fail_waiting),
    .open_fail    (open_fail),
    .beat_valid   (beat_valid),
    .beat_mcast   (beat_mcast),
    .beat_lossless(beat_lossless),
    .mc_drawn     (mc_drawn),
    .mc_kept      (mc_kept),
    .mc_count     (mc_count),
    .beat_replica_fits(beat_replica_fits)
);

bind ltm_adm_counters ltm_adm_counters_check u_counters_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .commit       (commit),
    .reverse_valid(reverse_valid),
    .reverse_ports(reverse_ports),
    .reverse_class(reverse_class),
    .reverse_group(reverse_group),
    .reverse_cells(reverse_cells),
    .reverse_resv (reverse_resv),
    .reverse_over (reverse_over),
    .pop_valid    (pop_valid),
    .pop_queue    (pop_queue),
    .pop_cells    (pop_cells),
    .lane_valid   (lane_valid),
    .lane_group   (lane_group),
    .lane_resv    (lane_resv),
    .q_resv       (q_resv),
    .q_shared     (q_shared),
    .g_resv       (g_resv),
    .g_shared     (g_shared),
    .g_headroom   (g_headroom),
    .egress_total (egress_total),
    .egress_pending(egress_pending),
    .egress_use   (egress_use),
    .ingress_use  (ingress_use),
    .q_mark       (q_mark_now),
    .g_mark       (g_mark_now)
);
