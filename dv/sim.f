dv/macros/ltm_macro_sp_model.sv
dv/macros/fakeram7_2048x39.sv
dv/macros/fakeram7_256x34.sv
dv/macros/fakeram7_128x64.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeregfile_128x64.sv
dv/check/ltm_fifo_check.sv
dv/check/ltm_handshake_check.sv
dv/check/ltm_common_binds.sv
dv/check/ltm_csr_check.sv
dv/check/ltm_csr_bind.sv
dv/check/ltm_top_check.sv
dv/check/ltm_cell_link_check.sv
dv/check/ltm_path_two_check.sv
dv/check/ltm_top_bind.sv
dv/check/ltm_maint_wait_check.sv
dv/check/ltm_maint_wait_bind.sv
dv/check/ltm_dequeue_check.sv
dv/check/ltm_dequeue_bind.sv
dv/check/ltm_scheduler_check.sv
dv/check/ltm_sched_dwrr_check.sv
dv/check/ltm_scheduler_bind.sv
dv/check/ltm_port_calendar_check.sv
dv/check/ltm_port_calendar_bind.sv
dv/check/ltm_cell_pool_check.sv
dv/check/ltm_free_list_check.sv
dv/check/ltm_release_count_check.sv
dv/check/ltm_pool_release_check.sv
dv/check/ltm_queue_order_check.sv
dv/check/ltm_ownership_binds.sv
dv/check/ltm_cell_pool_bind.sv
dv/check/ltm_queue_link_check.sv
dv/check/ltm_queue_order_two_check.sv
dv/check/ltm_queue_link_bind.sv
dv/check/ltm_adm_pair_check.sv
dv/check/ltm_adm_lockstep_check.sv
dv/check/ltm_admission_check.sv
dv/check/ltm_adm_decide_check.sv
dv/check/ltm_adm_counters_check.sv
dv/check/ltm_admission_bind.sv
dv/check/ltm_sched_commit_check.sv
dv/check/ltm_sched_commit_bind.sv
dv/check/ltm_aging_check.sv
dv/check/ltm_aging_bind.sv
dv/check/ltm_pfc_gen_check.sv
dv/check/ltm_pfc_gen_bind.sv
dv/check/ltm_mc_replicator_check.sv
dv/check/ltm_replica_ids_check.sv
dv/check/ltm_mc_replicator_bind.sv
dv/check/ltm_csr_counters_check.sv
dv/check/ltm_csr_counters_bind.sv
dv/check/ltm_watchdog_check.sv
dv/check/ltm_watchdog_bind.sv
dv/check/ltm_top_cover.sv
dv/check/ltm_adm_cover.sv
dv/check/ltm_cover_bind.sv
