rtl/ltm_pkg.sv
rtl/ltm_adm_pkg.sv
rtl/ifc/ltm_link_if.sv
rtl/ifc/ltm_queue_if.sv
rtl/ifc/ltm_cell_link_if.sv
rtl/ifc/ltm_release_if.sv
rtl/ifc/ltm_discharge_if.sv
rtl/ifc/ltm_chain_if.sv
rtl/ifc/ltm_slot_if.sv
rtl/ifc/ltm_port_if.sv
rtl/ifc/ltm_egress_if.sv
rtl/ifc/ltm_cfg_if.sv
rtl/ifc/ltm_replica_if.sv
rtl/ifc/ltm_replica_take_if.sv
rtl/ifc/ltm_id_return_if.sv
rtl/ifc/ltm_pfc_if.sv
rtl/ifc/ltm_thresh_if.sv
rtl/ifc/ltm_sched_cfg_if.sv
rtl/ifc/ltm_age_if.sv
rtl/ifc/ltm_qevent_if.sv
rtl/ifc/ltm_wd_if.sv
rtl/common/ltm_ram_1rw.sv
rtl/common/ltm_ram_1r1w.sv
rtl/common/ltm_fifo.sv
rtl/common/ltm_skid.sv
rtl/ltm_cell_pool.sv
rtl/ltm_admission.sv
rtl/ltm_queue_link.sv
rtl/ltm_scheduler.sv
rtl/ltm_port_calendar.sv
rtl/ltm_dequeue.sv
rtl/ltm_csr.sv
rtl/ltm_pfc_gen.sv
rtl/ltm_aging.sv
rtl/ltm_top.sv
rtl/ltm_csr_events.sv
rtl/ltm_port_walker.sv
rtl/ltm_maint_walker.sv
rtl/ltm_sched_dwrr.sv
rtl/ltm_adm_counters.sv
rtl/ltm_adm_decide.sv
rtl/ltm_free_list.sv
rtl/ltm_release_count.sv
rtl/ltm_cell_link.sv
rtl/ltm_csr_setting.sv
rtl/ltm_csr_adm_set.sv
rtl/ltm_csr_sched_set.sv
rtl/ltm_sched_shaper.sv
rtl/ltm_sched_guar.sv
rtl/ltm_adm_check.sv
rtl/ltm_replica_ids.sv
rtl/ltm_mc_replicator.sv
rtl/ltm_csr_counters.sv
rtl/ltm_csr_wd_set.sv
rtl/ltm_watchdog.sv
rtl/ltm_adm_mcast_check.sv
rtl/ltm_adm_ids.sv
rtl/ltm_adm_parse.sv
