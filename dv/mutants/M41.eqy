# M41 selects the class of the open record from rec_queue[CLASS_W:0] in place of
# rec_queue[CLASS_W-1:0]. The field is CLASS_W bits wide, so the extra bit is dropped.
[gold]
plugin -i slang
read_slang --allow-toplevel-iface-ports rtl/ltm_pkg.sv rtl/ifc/ltm_link_if.sv rtl/ifc/ltm_release_if.sv rtl/ifc/ltm_chain_if.sv rtl/ifc/ltm_replica_if.sv rtl/ifc/ltm_qevent_if.sv rtl/common/ltm_skid.sv gold/ltm_adm_decide.sv --top ltm_adm_decide
prep -flatten -top ltm_adm_decide
memory_map
opt -full

[gate]
plugin -i slang
read_slang --allow-toplevel-iface-ports rtl/ltm_pkg.sv rtl/ifc/ltm_link_if.sv rtl/ifc/ltm_release_if.sv rtl/ifc/ltm_chain_if.sv rtl/ifc/ltm_replica_if.sv rtl/ifc/ltm_qevent_if.sv rtl/common/ltm_skid.sv rtl/ltm_adm_decide.sv --top ltm_adm_decide
prep -flatten -top ltm_adm_decide
memory_map
opt -full

[strategy sat]
use sat
depth 5
