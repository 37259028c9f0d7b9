dv/unit/cell_pool/tb_cell_pool.sv
