rtl/ltm_pkg.sv
rtl/ifc/ltm_link_if.sv
rtl/ifc/ltm_queue_if.sv
rtl/ifc/ltm_cell_link_if.sv
rtl/ifc/ltm_port_if.sv
rtl/ifc/ltm_age_if.sv
rtl/ifc/ltm_cfg_if.sv
rtl/common/ltm_ram_1r1w.sv
rtl/ltm_cell_link.sv
rtl/ltm_queue_link.sv
formal/ltm_formal_queue_two.sv
