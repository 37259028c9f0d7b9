dv/unit/port_calendar/tb_port_calendar.sv
