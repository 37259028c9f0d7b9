rtl/ltm_pkg.sv
rtl/ifc/ltm_replica_if.sv
rtl/ifc/ltm_replica_take_if.sv
rtl/ifc/ltm_id_return_if.sv
rtl/common/ltm_ram_1rw.sv
rtl/ltm_free_list.sv
rtl/ltm_replica_ids.sv
formal/ltm_formal_repl_ids.sv
