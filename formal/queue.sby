# Queue link manager: order and occupancy of four queues, and in the two-lane build the
# pop order across the sub-queues of four queues of a half, also with stamps from a free start
[tasks]
ordering one
state one
state_induct one
occupancy one
cover one cover_mode
ordering_two two
ordering_two_induct two
cover_two two cover_mode
ordering_wrap two
cover_wrap two cover_mode

[options]
cover_mode: mode cover
cover: depth 8
cover_two: depth 8
cover_wrap: depth 8
ordering: mode bmc
ordering: depth 8
state: mode bmc
state: depth 6
state_induct: mode prove
state_induct: depth 1
occupancy: mode prove
occupancy: depth 8
ordering_two: mode bmc
ordering_two: depth 8
ordering_two_induct: mode prove
ordering_two_induct: depth 8
ordering_wrap: mode bmc
ordering_wrap: depth 8

[engines]
one: smtbmc yices
ordering_two: abc bmc3
ordering_two_induct: smtbmc yices
cover_two: smtbmc yices
ordering_wrap: abc bmc3
cover_wrap: smtbmc yices

[script]
ordering: read_slang -D LTM_FORMAL -D PROVE_ORDERING -f formal/queue.f --top ltm_formal_queue
state: read_slang -D LTM_FORMAL -D PROVE_ORDERING -D PROVE_STATE -f formal/queue.f --top ltm_formal_queue
state_induct: read_slang -D LTM_FORMAL -D PROVE_ORDERING -D PROVE_STATE -f formal/queue.f --top ltm_formal_queue
occupancy: read_slang -D LTM_FORMAL -D PROVE_OCCUPANCY -f formal/queue.f --top ltm_formal_queue
cover: read_slang -D LTM_FORMAL -D COVER -f formal/queue.f --top ltm_formal_queue
ordering_two: read_slang -D LTM_FORMAL -D LTM_TWO_LANE -f formal/queue_two.f --top ltm_formal_queue_two
ordering_two_induct: read_slang -D LTM_FORMAL -D LTM_TWO_LANE -f formal/queue_two.f --top ltm_formal_queue_two
cover_two: read_slang -D LTM_FORMAL -D LTM_TWO_LANE -D COVER -f formal/queue_two.f --top ltm_formal_queue_two
ordering_wrap: read_slang -D LTM_FORMAL -D LTM_TWO_LANE -D LTM_FORMAL_FREE_STAMPS -f formal/queue_two.f --top ltm_formal_queue_two
cover_wrap: read_slang -D LTM_FORMAL -D LTM_TWO_LANE -D LTM_FORMAL_FREE_STAMPS -D COVER -f formal/queue_two.f --top ltm_formal_queue_two
one: prep -top ltm_formal_queue
two: prep -top ltm_formal_queue_two
memory_map
opt -fast

[files]
rtl rtl
formal formal
