rtl/ltm_pkg.sv
rtl/ifc/ltm_link_if.sv
rtl/ifc/ltm_replica_if.sv
rtl/ifc/ltm_replica_take_if.sv
rtl/ifc/ltm_id_return_if.sv
rtl/ifc/ltm_port_if.sv
rtl/common/ltm_ram_1rw.sv
rtl/common/ltm_ram_1r1w.sv
rtl/ltm_free_list.sv
rtl/ltm_replica_ids.sv
rtl/ltm_mc_replicator.sv
formal/ltm_formal_repl.sv
