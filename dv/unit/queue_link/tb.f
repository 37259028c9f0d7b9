dv/unit/queue_link/tb_queue_link.sv
