# Queue link manager: order and occupancy of four queues
[tasks]
ordering
occupancy
cover

[options]
cover: mode cover
cover: depth 8
ordering: mode bmc
ordering: depth 8
occupancy: mode prove
occupancy: depth 8

[engines]
smtbmc yices

[script]
ordering: read_slang -D LTM_FORMAL -D PROVE_ORDERING -f formal/queue.f --top ltm_formal_queue
occupancy: read_slang -D LTM_FORMAL -D PROVE_OCCUPANCY -f formal/queue.f --top ltm_formal_queue
cover: read_slang -D LTM_FORMAL -D COVER -f formal/queue.f --top ltm_formal_queue
prep -top ltm_formal_queue
memory_map
opt -fast

[files]
rtl rtl
formal formal
