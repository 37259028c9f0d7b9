# M60 makes charge_resv, lane 0's charge under its one-lane name, take lane 1's reserved cells.
# Only the one-lane build's cover points and the admission proof harness read charge_resv,
# and nothing in the two-lane build, which the row's test runs, so admission is the same
# there on both sides. The stages below admission, unchanged, are black boxes, but for the
# pair and decision stages, whose interface ports a black box cannot take.
[gold]
plugin -i slang
read_slang -D LTM_TWO_LANE --allow-toplevel-iface-ports --blackboxed-module ltm_adm_parse --blackboxed-module ltm_adm_counters --blackboxed-module ltm_adm_ids --blackboxed-module ltm_adm_check --blackboxed-module ltm_adm_mcast_check rtl/ltm_pkg.sv rtl/ltm_adm_pkg.sv rtl/ifc/ltm_age_if.sv rtl/ifc/ltm_cell_link_if.sv rtl/ifc/ltm_cfg_if.sv rtl/ifc/ltm_chain_if.sv rtl/ifc/ltm_discharge_if.sv rtl/ifc/ltm_egress_if.sv rtl/ifc/ltm_id_return_if.sv rtl/ifc/ltm_link_if.sv rtl/ifc/ltm_pfc_if.sv rtl/ifc/ltm_port_if.sv rtl/ifc/ltm_qevent_if.sv rtl/ifc/ltm_queue_if.sv rtl/ifc/ltm_release_if.sv rtl/ifc/ltm_replica_if.sv rtl/ifc/ltm_replica_take_if.sv rtl/ifc/ltm_sched_cfg_if.sv rtl/ifc/ltm_slot_if.sv rtl/ifc/ltm_thresh_if.sv rtl/ifc/ltm_wd_if.sv rtl/common/ltm_skid.sv rtl/ltm_adm_parse.sv rtl/ltm_adm_check.sv rtl/ltm_adm_mcast_check.sv rtl/ltm_adm_decide.sv rtl/ltm_adm_pair.sv rtl/ltm_adm_counters.sv rtl/ltm_adm_ids.sv gold/ltm_admission.sv --top ltm_admission
prep -flatten -top ltm_admission
memory_map
opt -full

[gate]
plugin -i slang
read_slang -D LTM_TWO_LANE --allow-toplevel-iface-ports --blackboxed-module ltm_adm_parse --blackboxed-module ltm_adm_counters --blackboxed-module ltm_adm_ids --blackboxed-module ltm_adm_check --blackboxed-module ltm_adm_mcast_check rtl/ltm_pkg.sv rtl/ltm_adm_pkg.sv rtl/ifc/ltm_age_if.sv rtl/ifc/ltm_cell_link_if.sv rtl/ifc/ltm_cfg_if.sv rtl/ifc/ltm_chain_if.sv rtl/ifc/ltm_discharge_if.sv rtl/ifc/ltm_egress_if.sv rtl/ifc/ltm_id_return_if.sv rtl/ifc/ltm_link_if.sv rtl/ifc/ltm_pfc_if.sv rtl/ifc/ltm_port_if.sv rtl/ifc/ltm_qevent_if.sv rtl/ifc/ltm_queue_if.sv rtl/ifc/ltm_release_if.sv rtl/ifc/ltm_replica_if.sv rtl/ifc/ltm_replica_take_if.sv rtl/ifc/ltm_sched_cfg_if.sv rtl/ifc/ltm_slot_if.sv rtl/ifc/ltm_thresh_if.sv rtl/ifc/ltm_wd_if.sv rtl/common/ltm_skid.sv rtl/ltm_adm_parse.sv rtl/ltm_adm_check.sv rtl/ltm_adm_mcast_check.sv rtl/ltm_adm_decide.sv rtl/ltm_adm_pair.sv rtl/ltm_adm_counters.sv rtl/ltm_adm_ids.sv rtl/ltm_admission.sv --top ltm_admission
prep -flatten -top ltm_admission
memory_map
opt -full

# charge_resv is left unmatched, so that the nets it names on either side stay matched by
# their own names.
[match ltm_admission]
gold-nomatch charge_resv
gate-nomatch charge_resv

[collect *]
group * \1

# sat leaves the wide stage registers' partitions undecided, so pdr takes them.
[strategy sat]
use sat
depth 5
timeout 120

[strategy pdr]
use sby
engine abc pdr
