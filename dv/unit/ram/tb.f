dv/unit/ram/ltm_ram_shape_test.sv
dv/unit/ram/tb_ram.sv
