dv/unit/mc_replicator/tb_mc_replicator.sv
