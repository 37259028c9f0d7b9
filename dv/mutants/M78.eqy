# M78 indexes the pushed entries of a spill slot's write data with one more bit of the
# offset. The data is written only while the offset is below the spill push count, at most
# PUSHES, so that bit is zero in every write and the written entries are the same. The
# free list is taken with the two-lane build's parameters (four pushes, two pops), and the
# list RAM, unchanged, is a black box.
[gold]
plugin -i slang
read_slang -G PUSHES=4 -G POPS=2 --blackboxed-module ltm_ram_1rw rtl/common/ltm_ram_1rw.sv dv/macros/fakeram7_2048x39.sv dv/macros/fakeram7_256x256.sv dv/macros/fakeram7_256x34.sv dv/macros/fakeram7_128x64.sv dv/macros/ltm_macro_sp_model.sv gold/ltm_free_list.sv --top ltm_free_list
prep -flatten -top ltm_free_list
memory_map
opt -full

[gate]
plugin -i slang
read_slang -G PUSHES=4 -G POPS=2 --blackboxed-module ltm_ram_1rw rtl/common/ltm_ram_1rw.sv dv/macros/fakeram7_2048x39.sv dv/macros/fakeram7_256x256.sv dv/macros/fakeram7_256x34.sv dv/macros/fakeram7_128x64.sv dv/macros/ltm_macro_sp_model.sv rtl/ltm_free_list.sv --top ltm_free_list
prep -flatten -top ltm_free_list
memory_map
opt -full

[strategy sat]
use sat
depth 5
