# Queue link manager and dequeue engine: each cell leaves once per replica, in chain order
[tasks]
conservation
progress
cover

[options]
cover: mode cover
cover: depth 7
~cover: mode bmc
~cover: depth 7

[engines]
smtbmc yices

[script]
conservation: read_slang -D LTM_FORMAL -D PROVE_CONSERVATION -f formal/deq.f --top ltm_formal_deq
progress: read_slang -D LTM_FORMAL -D PROVE_PROGRESS -f formal/deq.f --top ltm_formal_deq
cover: read_slang -D LTM_FORMAL -D COVER -f formal/deq.f --top ltm_formal_deq
prep -top ltm_formal_deq
memory_map
opt -fast

[files]
rtl rtl
formal formal
