# M26 widens the write data of the egress pool setting to wdata[OCC_W:0]. The setting's
# port is OCC_W bits wide, so the connection keeps wdata[OCC_W-1:0] as before.
[gold]
plugin -i slang
read_slang --allow-toplevel-iface-ports rtl/ltm_pkg.sv rtl/ifc/ltm_thresh_if.sv rtl/ltm_csr_setting.sv gold/ltm_csr_adm_set.sv --top ltm_csr_adm_set
prep -top ltm_csr_adm_set
memory_map
opt -full

[gate]
plugin -i slang
read_slang --allow-toplevel-iface-ports rtl/ltm_pkg.sv rtl/ifc/ltm_thresh_if.sv rtl/ltm_csr_setting.sv rtl/ltm_csr_adm_set.sv --top ltm_csr_adm_set
prep -top ltm_csr_adm_set
memory_map
opt -full

[strategy sat]
use sat
depth 5
