// Checker bind for the PFC generator
bind ltm_pfc_gen ltm_pfc_gen_check u_pfc_gen_check (
    .clk            (clk),
    .rst_n          (rst_n),
    .pfc_xoff       (pfc_xoff),
    .pfc_send       (pfc_send),
    .pfc_quanta     (pfc_quanta),
    .scan_group     (pfc.scan_group),
    .arr_valid      (pfc.arr_valid),
    .arr_group      (pfc.arr_group),
    .arr_headroom   (pfc.arr_headroom),
    .arr_shared     (pfc.arr_shared),
    .arr_limit      (pfc.arr_limit),
    .arr_ids        (pfc.arr_ids),
    .arr_id_room    (pfc.arr_id_room),
    .arr_id_headroom(pfc.arr_id_headroom),
    .hyst           (thresh.g_hyst),
    .status_xoff    (cfg.pfc_xoff),
    .lossless       (thresh.lossless),
    .quanta         (thresh.pfc_quanta),
    .refresh        (thresh.pfc_refresh),
    .commit         (thresh.commit)
);
