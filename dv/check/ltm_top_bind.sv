// Port checker on the top
bind ltm_top ltm_top_check u_top_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .alloc_valid  (alloc_valid),
    .alloc_ready  (alloc_ready),
    .alloc_cell   (alloc_cell),
    .enq_valid    (enq_valid),
    .enq_ready    (enq_ready),
    .enq_cell     (enq_cell),
    .enq_sop      (enq_sop),
    .enq_eop      (enq_eop),
    .enq_len      (enq_len),
    .enq_src_port (enq_src_port),
    .enq_pri      (enq_pri),
    .enq_tc       (enq_tc),
    .enq_port_mask(enq_port_mask),
    .enq_ect      (enq_ect),
    .enq_discard  (enq_discard),
    .egr_valid    (egr_valid),
    .egr_cell     (egr_cell),
    .egr_sop      (egr_sop),
    .egr_eop      (egr_eop),
    .egr_len      (egr_len),
    .egr_tc       (egr_tc),
    .egr_ce       (egr_ce),
    .egr_tag      (egr_tag),
    .egr_credit   (egr_credit),
    .rel_valid    (rel_valid),
    .rel_cell     (rel_cell),
    .rel_tag      (rel_tag),
    .pfc_xoff     (pfc_xoff),
    .pfc_send     (pfc_send),
    .pfc_quanta   (pfc_quanta),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .pwdata       (pwdata),
    .pstrb        (pstrb),
    .prdata       (prdata),
    .pready       (pready),
    .pslverr      (pslverr),
    .irq          (irq),
    .init_done    (init_done)
);

// Cell links read by the walkers of both halves, in the two-lane build
`ifdef LTM_TWO_LANE
bind ltm_top ltm_cell_link_check u_cell_link_check (
    .clk       (clk),
    .rst_n     (rst_n),
    .link_valid({link[1].link_valid, link[0].link_valid}),
    .link_cell ({link[1].link_cell, link[0].link_cell}),
    .link_next ({link[1].link_next, link[0].link_next}),
    .rd_valid  ({cell_link[1].rd_valid, cell_link[0].rd_valid}),
    .rd_cell   ({cell_link[1].rd_cell, cell_link[0].rd_cell}),
    .rd_lane   ({cell_link[1].rd_lane, cell_link[0].rd_lane}),
    .rd_next   ({cell_link[1].rd_next, cell_link[0].rd_next})
);
`endif

// Cells through either lane and either half, the counterpart of formal.path.round_trip_two.
// The block ignores releases until init_done, so the checker counts only those after it.
`ifdef LTM_TWO_LANE
bind ltm_top ltm_path_two_check u_path_two_check (
    .clk        (clk),
    .rst_n      (rst_n),
    .alloc_valid(alloc_valid),
    .alloc_ready(alloc_ready),
    .alloc_cell (alloc_cell),
    .link_valid ({link[1].link_valid, link[0].link_valid}),
    .link_cell  ({link[1].link_cell, link[0].link_cell}),
    .link_next  ({link[1].link_next, link[0].link_next}),
    .app_valid  ({link[1].app_valid, link[0].app_valid}),
    .app_queue  ({link[1].app_queue, link[0].app_queue}),
    .app_desc   ({link[1].app_desc, link[0].app_desc}),
    .egr_valid  (egr_valid),
    .egr_cell   (egr_cell),
    .egr_sop    (egr_sop),
    .egr_tag    (egr_tag),
    .rel_valid  (rel_valid & {LANES{init_done}}),
    .rel_cell   (rel_cell),
    .free_valid (u_cell_pool.free_valid),
    .free_cell  (u_cell_pool.free_cell)
);
`endif
