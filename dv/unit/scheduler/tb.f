dv/unit/scheduler/tb_scheduler.sv
