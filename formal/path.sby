# A cell from the free list through a queue and the dequeue engine back to the free list
[tasks]
round_trip
cover

[options]
cover: mode cover
cover: depth 30
round_trip: mode bmc
round_trip: depth 30

[engines]
smtbmc bitwuzla

[script]
round_trip: read_slang -D LTM_FORMAL -D PROVE_ROUND_TRIP -f formal/path.f --top ltm_formal_path
cover: read_slang -D LTM_FORMAL -D COVER -f formal/path.f --top ltm_formal_path
prep -top ltm_formal_path
memory_map
opt -fast

[files]
rtl rtl
formal formal
