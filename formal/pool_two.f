rtl/ltm_pkg.sv
rtl/ifc/ltm_release_if.sv
rtl/ifc/ltm_discharge_if.sv
rtl/ifc/ltm_cfg_if.sv
rtl/common/ltm_ram_1rw.sv
rtl/common/ltm_ram_1r1w.sv
rtl/ltm_free_list.sv
rtl/ltm_release_count.sv
rtl/ltm_cell_pool.sv
formal/ltm_formal_pool_two.sv
