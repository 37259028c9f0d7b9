rtl/ltm_pkg.sv
rtl/ltm_adm_pkg.sv
rtl/ifc/ltm_link_if.sv
rtl/ifc/ltm_queue_if.sv
rtl/ifc/ltm_release_if.sv
rtl/ifc/ltm_discharge_if.sv
rtl/ifc/ltm_chain_if.sv
rtl/ifc/ltm_port_if.sv
rtl/ifc/ltm_cfg_if.sv
rtl/ifc/ltm_replica_if.sv
rtl/ifc/ltm_pfc_if.sv
rtl/ifc/ltm_thresh_if.sv
rtl/ifc/ltm_age_if.sv
rtl/ifc/ltm_qevent_if.sv
rtl/ifc/ltm_wd_if.sv
rtl/common/ltm_skid.sv
rtl/ltm_adm_parse.sv
rtl/ltm_adm_check.sv
rtl/ltm_adm_mcast_check.sv
rtl/ltm_adm_counters.sv
rtl/ltm_adm_ids.sv
rtl/ltm_adm_decide.sv
rtl/ltm_adm_pair.sv
rtl/ltm_admission.sv
dv/check/ltm_adm_pair_check.sv
dv/check/ltm_adm_lockstep_check.sv
formal/ltm_formal_adm_pair.sv
