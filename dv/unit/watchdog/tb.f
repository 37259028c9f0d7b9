dv/unit/watchdog/tb_watchdog.sv
