# Multicast replicator: replica ids, replicas of each packet in order, releases of a cell,
# and the id list of the two-lane build
[tasks]
ids one proof
order one proof
release one proof
ids_two two
cover one cover_mode
cover_two two cover_mode

[options]
cover_mode: mode cover
cover_mode: depth 20
proof: mode prove
proof: depth 8
ids_two: mode prove
ids_two: depth 2

[engines]
smtbmc bitwuzla

[script]
ids: read_slang -D LTM_FORMAL -D PROVE_IDS -f formal/repl.f --top ltm_formal_repl
order: read_slang -D LTM_FORMAL -D PROVE_ORDER -f formal/repl.f --top ltm_formal_repl
release: read_slang -D LTM_FORMAL -D PROVE_RELEASE -f formal/repl.f --top ltm_formal_repl
cover: read_slang -D LTM_FORMAL -D COVER -f formal/repl.f --top ltm_formal_repl
ids_two: read_slang -D LTM_FORMAL -D LTM_TWO_LANE -D LTM_FORMAL_WIDE_IDS -f formal/repl_ids.f --top ltm_formal_repl_ids
cover_two: read_slang -D LTM_FORMAL -D LTM_TWO_LANE -D LTM_FORMAL_WIDE_IDS -D COVER -f formal/repl_ids.f --top ltm_formal_repl_ids
one: prep -top ltm_formal_repl
two: prep -top ltm_formal_repl_ids
memory_map
opt -fast

[files]
rtl rtl
formal formal
