# Cell pointer manager: conservation of every cell and the way to the free list
[tasks]
conservation
progress
maint_share
maint_share_deep
cover

[options]
cover: mode cover
cover: depth 25
conservation: mode bmc
conservation: depth 25
progress: mode prove
progress: depth 22
maint_share: mode prove
maint_share: depth 22
maint_share_deep: mode bmc
maint_share_deep: depth 40

[engines]
smtbmc yices

[script]
conservation: read_slang -D LTM_FORMAL -D PROVE_CONSERVATION -f formal/pool.f --top ltm_formal_pool
progress: read_slang -D LTM_FORMAL -D PROVE_PROGRESS -f formal/pool.f --top ltm_formal_pool
maint_share: read_slang -D LTM_FORMAL -D PROVE_MAINT_SHARE -f formal/pool.f --top ltm_formal_pool
maint_share_deep: read_slang -D LTM_FORMAL -D PROVE_MAINT_SHARE -f formal/pool.f --top ltm_formal_pool
cover: read_slang -D LTM_FORMAL -D COVER -f formal/pool.f --top ltm_formal_pool
prep -top ltm_formal_pool
memory_map
opt -fast

[files]
rtl rtl
formal formal
