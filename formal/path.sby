# A cell from the free list through a queue and the dequeue engine back to the free list,
# and in the two-lane build through either lane and either half
[tasks]
round_trip one
cover one cover_mode
round_trip_two two
cover_two two cover_mode

[options]
cover_mode: mode cover
cover: depth 30
cover_two: depth 26
round_trip: mode bmc
round_trip: depth 30
round_trip_two: mode bmc
round_trip_two: depth 26

[engines]
one: smtbmc bitwuzla
round_trip_two: abc bmc3
cover_two: smtbmc bitwuzla

[script]
round_trip: read_slang -D LTM_FORMAL -D PROVE_ROUND_TRIP -f formal/path.f --top ltm_formal_path
cover: read_slang -D LTM_FORMAL -D COVER -f formal/path.f --top ltm_formal_path
round_trip_two: read_slang -D LTM_FORMAL -D LTM_TWO_LANE -D PROVE_ROUND_TRIP -f formal/path_two.f --top ltm_formal_path_two
cover_two: read_slang -D LTM_FORMAL -D LTM_TWO_LANE -D COVER -f formal/path_two.f --top ltm_formal_path_two
one: prep -top ltm_formal_path
two: prep -top ltm_formal_path_two
memory_map
opt -fast

[files]
rtl rtl
formal formal
