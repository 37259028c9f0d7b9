# M40 saturates a replica count at NUM_PORTS with >= in place of >. For a count of exactly
# NUM_PORTS both return NUM_PORTS, so the function is unchanged.
[gold]
plugin -i slang
read_slang --allow-toplevel-iface-ports rtl/ltm_pkg.sv rtl/ifc/ltm_queue_if.sv gold/ltm_adm_ids.sv --top ltm_adm_ids
prep -top ltm_adm_ids
memory_map
opt -full

[gate]
plugin -i slang
read_slang --allow-toplevel-iface-ports rtl/ltm_pkg.sv rtl/ifc/ltm_queue_if.sv rtl/ltm_adm_ids.sv --top ltm_adm_ids
prep -top ltm_adm_ids
memory_map
opt -full

[strategy sat]
use sat
depth 5
