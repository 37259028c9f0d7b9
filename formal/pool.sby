# Cell pointer manager: conservation of every cell and the way to the free list, and
# conservation in the two-lane build
[tasks]
conservation one
progress one
maint_share one
maint_share_deep one
cover one
conservation_two two
conservation_two_induct two
cover_two two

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
conservation_two: mode bmc
conservation_two: depth 24
conservation_two_induct: mode prove
conservation_two_induct: depth 2
cover_two: mode cover
cover_two: depth 25

[engines]
one: smtbmc yices
conservation_two: abc bmc3
conservation_two_induct: smtbmc yices
cover_two: smtbmc yices

[script]
conservation: read_slang -D LTM_FORMAL -D PROVE_CONSERVATION -f formal/pool.f --top ltm_formal_pool
progress: read_slang -D LTM_FORMAL -D PROVE_PROGRESS -f formal/pool.f --top ltm_formal_pool
maint_share: read_slang -D LTM_FORMAL -D PROVE_MAINT_SHARE -f formal/pool.f --top ltm_formal_pool
maint_share_deep: read_slang -D LTM_FORMAL -D PROVE_MAINT_SHARE -f formal/pool.f --top ltm_formal_pool
cover: read_slang -D LTM_FORMAL -D COVER -f formal/pool.f --top ltm_formal_pool
conservation_two: read_slang -D LTM_FORMAL -D LTM_TWO_LANE -f formal/pool_two.f --top ltm_formal_pool_two
conservation_two_induct: read_slang -D LTM_FORMAL -D LTM_TWO_LANE -D POOL_EVERY_CELL -f formal/pool_two.f --top ltm_formal_pool_two
cover_two: read_slang -D LTM_FORMAL -D LTM_TWO_LANE -D COVER -f formal/pool_two.f --top ltm_formal_pool_two
one: prep -top ltm_formal_pool
two: prep -top ltm_formal_pool_two
memory_map
opt -fast

[files]
rtl rtl
formal formal
