# Multicast replicator: replica ids, replicas of each packet in order, releases of a cell
[tasks]
ids
order
release
cover

[options]
cover: mode cover
cover: depth 20
~cover: mode prove
~cover: depth 8

[engines]
smtbmc bitwuzla

[script]
ids: read_slang -D LTM_FORMAL -D PROVE_IDS -f formal/repl.f --top ltm_formal_repl
order: read_slang -D LTM_FORMAL -D PROVE_ORDER -f formal/repl.f --top ltm_formal_repl
release: read_slang -D LTM_FORMAL -D PROVE_RELEASE -f formal/repl.f --top ltm_formal_repl
cover: read_slang -D LTM_FORMAL -D COVER -f formal/repl.f --top ltm_formal_repl
prep -top ltm_formal_repl
memory_map
opt -fast

[files]
rtl rtl
formal formal
