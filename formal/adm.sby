# Admission's second stage: a passing replica queue check implies that one replica fits
[tasks]
fits
cover

[options]
cover: mode cover
cover: depth 10
fits: mode prove
fits: depth 8

[engines]
smtbmc yices

[script]
fits: read_slang --allow-toplevel-iface-ports -f formal/adm.f --top ltm_admission
cover: read_slang -D COVER --allow-toplevel-iface-ports -f formal/adm.f --top ltm_admission
prep -top ltm_admission
memory_map
opt -fast

[files]
rtl rtl
formal formal
