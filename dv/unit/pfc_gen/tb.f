dv/unit/pfc_gen/tb_pfc_gen.sv
