// Checker on the configuration block
bind ltm_csr ltm_csr_check #(
    .INT_W(INT_W)
) u_csr_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .paddr       (paddr),
    .pwdata      (pwdata),
    .pstrb       (pstrb),
    .pprot       (pprot),
    .prdata      (prdata),
    .pready      (pready),
    .pslverr     (pslverr),
    .irq         (irq),
    .mode        (mode_q),
    .port_enable (port_enable_q),
    .quantum     (quantum_q),
    .credit_depth(credit_depth_q),
    .weight_m1   (weight_m1_q),
    .int_enable  (int_enable_q),
    .int_status  (int_status),
    .flush_valid (flush_valid_q),
    .drained     (cfg.drained)
);
