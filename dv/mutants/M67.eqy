# M67 drops the negation in the one-lane arm of the pop merge, the else branch of a
# LANES > 1 generate if. The two-lane build, which the row's test runs, does not elaborate
# that arm, so the queue link manager of the two-lane build is the same on both sides. The
# RAM wrappers and the cell link, unchanged, are black boxes.
[gold]
plugin -i slang
read_slang -D LTM_TWO_LANE --allow-toplevel-iface-ports --blackboxed-module ltm_ram_1r1w --blackboxed-module ltm_cell_link rtl/ltm_pkg.sv rtl/ifc/ltm_link_if.sv rtl/ifc/ltm_queue_if.sv rtl/ifc/ltm_cell_link_if.sv rtl/ifc/ltm_port_if.sv rtl/ifc/ltm_age_if.sv rtl/ifc/ltm_cfg_if.sv rtl/common/ltm_ram_1r1w.sv dv/macros/fakeregfile_128x64.sv rtl/ltm_cell_link.sv gold/ltm_queue_link.sv --top ltm_queue_link
prep -flatten -top ltm_queue_link
memory_map
opt -full

[gate]
plugin -i slang
read_slang -D LTM_TWO_LANE --allow-toplevel-iface-ports --blackboxed-module ltm_ram_1r1w --blackboxed-module ltm_cell_link rtl/ltm_pkg.sv rtl/ifc/ltm_link_if.sv rtl/ifc/ltm_queue_if.sv rtl/ifc/ltm_cell_link_if.sv rtl/ifc/ltm_port_if.sv rtl/ifc/ltm_age_if.sv rtl/ifc/ltm_cfg_if.sv rtl/common/ltm_ram_1r1w.sv dv/macros/fakeregfile_128x64.sv rtl/ltm_cell_link.sv rtl/ltm_queue_link.sv --top ltm_queue_link
prep -flatten -top ltm_queue_link
memory_map
opt -full

[collect *]
group * \1

[strategy sat]
use sat
depth 5
