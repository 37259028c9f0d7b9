dv/unit/queue_link/tb_queue_link_pkg.sv
dv/unit/queue_link/tb_queue_link_lanes.sv
dv/unit/queue_link/tb_queue_link.sv
