// Checker bind for the PFC generator
bind ltm_pfc_gen ltm_pfc_gen_check u_pfc_gen_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .pfc_xoff    (pfc_xoff),
    .pfc_send    (pfc_send),
    .pfc_quanta  (pfc_quanta),
    .scan_group  (pfc.scan_group),
    .arr_valid   (pfc.arr_valid),
    .arr_group   (pfc.arr_group),
    .arr_headroom(pfc.arr_headroom),
    .status_xoff (cfg.pfc_xoff),
    .lossless    (thresh.lossless),
    .quanta      (thresh.pfc_quanta),
    .refresh     (thresh.pfc_refresh),
    .commit      (thresh.commit)
);
