# Two-lane admission at full size: lane 1's decisions under the largest charge of lane 0's
# packet (pools, group limit, queue limits, replica queue limits, replica ids), equal enq_ready, and
# appends in acceptance order
[tasks]
pools rule
groups rule
queues rule
replicas rule
ids rule
ready
order

[options]
rule: mode bmc
rule: depth 7
ready: mode prove
ready: depth 8
order: mode bmc
order: depth 12

[engines]
smtbmc yices

[script]
pools: read_slang -D LTM_TWO_LANE -D PROVE_POOLS --allow-toplevel-iface-ports -f formal/adm_pair.f --top ltm_admission
groups: read_slang -D LTM_TWO_LANE -D PROVE_GROUPS --allow-toplevel-iface-ports -f formal/adm_pair.f --top ltm_admission
queues: read_slang -D LTM_TWO_LANE -D PROVE_QUEUES --allow-toplevel-iface-ports -f formal/adm_pair.f --top ltm_admission
replicas: read_slang -D LTM_TWO_LANE -D PROVE_REPLICAS --allow-toplevel-iface-ports -f formal/adm_pair.f --top ltm_admission
ids: read_slang -D LTM_TWO_LANE -D PROVE_IDS --allow-toplevel-iface-ports -f formal/adm_pair.f --top ltm_admission
ready: read_slang -D LTM_TWO_LANE -D PROVE_READY --allow-toplevel-iface-ports -f formal/adm_pair.f --top ltm_admission
order: read_slang -D LTM_TWO_LANE -D PROVE_ORDER --allow-toplevel-iface-ports -f formal/adm_pair.f --top ltm_admission
prep -top ltm_admission
memory_map
opt -fast

[files]
rtl rtl
formal formal
dv/check/ltm_adm_pair_check.sv dv/check/ltm_adm_pair_check.sv
dv/check/ltm_adm_lockstep_check.sv dv/check/ltm_adm_lockstep_check.sv
