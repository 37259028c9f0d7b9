rtl/ltm_pkg.sv
rtl/ifc/ltm_link_if.sv
rtl/ifc/ltm_queue_if.sv
rtl/ifc/ltm_cell_link_if.sv
rtl/ifc/ltm_release_if.sv
rtl/ifc/ltm_discharge_if.sv
rtl/ifc/ltm_chain_if.sv
rtl/ifc/ltm_slot_if.sv
rtl/ifc/ltm_port_if.sv
rtl/ifc/ltm_egress_if.sv
rtl/ifc/ltm_cfg_if.sv
rtl/ifc/ltm_id_return_if.sv
rtl/ifc/ltm_age_if.sv
rtl/ifc/ltm_wd_if.sv
rtl/common/ltm_ram_1rw.sv
rtl/common/ltm_ram_1r1w.sv
rtl/common/ltm_fifo.sv
rtl/ltm_free_list.sv
rtl/ltm_release_count.sv
rtl/ltm_cell_pool.sv
rtl/ltm_cell_link.sv
rtl/ltm_queue_link.sv
rtl/ltm_port_walker.sv
rtl/ltm_maint_walker.sv
rtl/ltm_dequeue.sv
formal/ltm_formal_path_two.sv
