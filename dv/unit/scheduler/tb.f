dv/unit/scheduler/tb_scheduler_half.sv
dv/unit/scheduler/tb_scheduler.sv
