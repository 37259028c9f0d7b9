# Queue link manager and dequeue engine: each cell leaves once per replica, in chain order
[tasks]
conservation
progress
order
order_cover
cover

[options]
cover: mode cover
cover: depth 7
order_cover: mode cover
order_cover: depth 10
conservation: mode bmc
conservation: depth 9
progress: mode bmc
progress: depth 16
order: mode bmc
order: depth 10

[engines]
conservation: smtbmc bitwuzla
progress: smtbmc bitwuzla
order: smtbmc bitwuzla
order_cover: smtbmc yices
cover: smtbmc yices

[script]
conservation: read_slang -D LTM_FORMAL -D PROVE_CONSERVATION -f formal/deq.f --top ltm_formal_deq
progress: read_slang -D LTM_FORMAL -D PROVE_PROGRESS -f formal/deq.f --top ltm_formal_deq
order: read_slang -D LTM_FORMAL -D PROVE_CONSERVATION -D CHAIN_ORDER -f formal/deq.f --top ltm_formal_deq
order_cover: read_slang -D LTM_FORMAL -D COVER -D CHAIN_ORDER -f formal/deq.f --top ltm_formal_deq
cover: read_slang -D LTM_FORMAL -D COVER -f formal/deq.f --top ltm_formal_deq
prep -top ltm_formal_deq
memory_map
opt -fast

[files]
rtl rtl
formal formal
