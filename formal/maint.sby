# Cell pool and an abstract egress side: the walker's counted release is taken within its bound
[tasks]
wait
cover

[options]
cover: mode cover
cover: depth 40
wait: mode prove
wait: depth 40

[engines]
smtbmc yices

[script]
wait: read_slang -D LTM_FORMAL -D PROVE_WAIT -f formal/maint.f --top ltm_formal_maint
cover: read_slang -D LTM_FORMAL -D COVER -f formal/maint.f --top ltm_formal_maint
prep -top ltm_formal_maint
memory_map
opt -fast

[files]
rtl rtl
formal formal
