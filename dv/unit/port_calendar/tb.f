dv/unit/port_calendar/tb_port_calendar_half.sv
dv/unit/port_calendar/tb_port_calendar.sv
