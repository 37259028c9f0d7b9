# Queue link manager: order and occupancy of four queues
[tasks]
ordering
state
state_induct
occupancy
cover

[options]
cover: mode cover
cover: depth 8
ordering: mode bmc
ordering: depth 8
state: mode bmc
state: depth 6
state_induct: mode prove
state_induct: depth 1
occupancy: mode prove
occupancy: depth 8

[engines]
smtbmc yices

[script]
ordering: read_slang -D LTM_FORMAL -D PROVE_ORDERING -f formal/queue.f --top ltm_formal_queue
state: read_slang -D LTM_FORMAL -D PROVE_ORDERING -D PROVE_STATE -f formal/queue.f --top ltm_formal_queue
state_induct: read_slang -D LTM_FORMAL -D PROVE_ORDERING -D PROVE_STATE -f formal/queue.f --top ltm_formal_queue
occupancy: read_slang -D LTM_FORMAL -D PROVE_OCCUPANCY -f formal/queue.f --top ltm_formal_queue
cover: read_slang -D LTM_FORMAL -D COVER -f formal/queue.f --top ltm_formal_queue
prep -top ltm_formal_queue
memory_map
opt -fast

[files]
rtl rtl
formal formal
