# Dequeue engine against a free multicast hold: no multicast cell leaves while it is up
[tasks]
emission
cover

[options]
cover: mode cover
cover: depth 8
emission: mode prove
emission: depth 6

[engines]
smtbmc yices

[script]
emission: read_slang -D LTM_FORMAL -D PROVE_EMISSION -f formal/hold.f --top ltm_formal_hold
cover: read_slang -D LTM_FORMAL -D COVER -f formal/hold.f --top ltm_formal_hold
prep -top ltm_formal_hold
memory_map
opt -fast

[files]
rtl rtl
formal formal
