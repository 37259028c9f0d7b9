// Checker bind for the port calendar
bind ltm_port_calendar ltm_port_calendar_check #(
    .HALF(HALF)
) u_port_calendar_check (
    .clk        (clk),
    .rst_n      (rst_n),
    .init_done  (cfg.init_done),
    .active_mode(active_mode),
    .port_enable(cfg.port_enable),
    .slot_valid (slot.slot_valid),
    .slot_port  (slot.slot_port),
    .credit_ok  (slot.credit_ok),
    .emit_valid (slot.emit_valid),
    .emit_port  (slot.emit_port),
    .egr_credit (egr_credit),
    .credit_take(credit_take),
    .outstanding(outstanding),
    .up         (port.up),
    .drained    (cfg.drained)
);
