// Ludza-TM top level: flat ports, unit instances and the interfaces between them
module ltm_top
  import ltm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Allocation, one stream per lane
    output logic  [LANES-1:0] alloc_valid,
    input  logic  [LANES-1:0] alloc_ready,
    output cell_t [LANES-1:0] alloc_cell,

    // Enqueue, one beat per lane
    input  logic [LANES-1:0]                enq_valid,
    output logic [LANES-1:0]                enq_ready,
    input  cell_t [LANES-1:0]               enq_cell,
    input  logic [LANES-1:0]                enq_sop,
    input  logic [LANES-1:0]                enq_eop,
    input  logic [LANES-1:0][    LEN_W-1:0] enq_len,
    input  logic [LANES-1:0][   PORT_W-1:0] enq_src_port,
    input  logic [LANES-1:0][    PRI_W-1:0] enq_pri,
    input  logic [LANES-1:0][  CLASS_W-1:0] enq_tc,
    input  logic [LANES-1:0][NUM_PORTS-1:0] enq_port_mask,
    input  logic [LANES-1:0]                enq_ect,
    input  logic [LANES-1:0]                enq_discard,

    // Read address, at most one port of each half per cycle
    output logic  [ NUM_PORTS-1:0]             egr_valid,
    output cell_t [HALVES-1:0]                 egr_cell,
    output logic  [HALVES-1:0]                 egr_sop,
    output logic  [HALVES-1:0]                 egr_eop,
    output logic  [HALVES-1:0][    LEN_W-1:0]  egr_len,
    output logic  [HALVES-1:0][  CLASS_W-1:0]  egr_tc,
    output logic  [HALVES-1:0]                 egr_ce,
    output logic  [HALVES-1:0][    TAG_W-1:0]  egr_tag,

    // Credit
    input logic [NUM_PORTS-1:0] egr_credit,

    // Release, one per lane
    input logic  [LANES-1:0]             rel_valid,
    input cell_t [LANES-1:0]             rel_cell,
    input logic  [LANES-1:0][ TAG_W-1:0] rel_tag,

    // PFC out, bit port * 8 + priority
    output logic [NUM_PORTS*NUM_PRIS-1:0] pfc_xoff,
    output logic [         NUM_PORTS-1:0] pfc_send,
    output logic [      NUM_PORTS*16-1:0] pfc_quanta,

    // PFC in, bit port * 8 + class
    input logic [NUM_PORTS*NUM_CLASSES-1:0] rx_pause,

    // APB
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [  APB_ADDR_W-1:0] paddr,
    input  logic [  APB_DATA_W-1:0] pwdata,
    input  logic [APB_DATA_W/8-1:0] pstrb,
    input  logic [             2:0] pprot,
    output logic [  APB_DATA_W-1:0] prdata,
    output logic                    pready,
    output logic                    pslverr,

    // Status
    output logic irq,
    output logic init_done
);

  ltm_link_if adm_link ();
  ltm_link_if link ();
  ltm_replica_if replica ();
  ltm_queue_if queue ();
  ltm_cell_link_if cell_link ();
  ltm_release_if drop_rel ();
  ltm_release_if maint_rel ();
  ltm_discharge_if discharge ();
  ltm_chain_if chain ();
  ltm_slot_if slot ();
  ltm_port_if port ();
  ltm_egress_if egress ();
  ltm_cfg_if cfg ();
  ltm_thresh_if thresh ();
  ltm_sched_cfg_if sched_cfg ();
  ltm_pfc_if pfc ();
  ltm_age_if age ();
  ltm_qevent_if qevent ();
  ltm_wd_if wd ();

  // Cell pointer manager
  ltm_cell_pool u_cell_pool (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_valid(alloc_valid),
      .alloc_ready(alloc_ready),
      .alloc_cell (alloc_cell),
      .rel_valid  (rel_valid),
      .rel_cell   (rel_cell),
      .rel_tag    (tag_t'(rel_tag)),
      .drop_rel   (drop_rel.sink),
      .maint_rel  (maint_rel.sink),
      .discharge  (discharge.pool),
      .cfg        (cfg.pool)
  );

  assign init_done = cfg.init_done;

  // Admission and accounting
  ltm_admission u_admission (
      .clk          (clk),
      .rst_n        (rst_n),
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
      .link         (adm_link.src),
      .drop_rel     (drop_rel.src),
      .chain        (chain.src),
      .discharge    (discharge.adm),
      .queue        (queue.adm),
      .port         (port.adm),
      .thresh       (thresh.adm),
      .pfc          (pfc.adm),
      .age          (age.adm),
      .replica      (replica.adm),
      .qevent       (qevent.adm),
      .wd           (wd.adm),
      .cfg          (cfg.adm)
  );

  // Multicast replicator
  ltm_mc_replicator u_mc_replicator (
      .clk     (clk),
      .rst_n   (rst_n),
      .adm_link(adm_link.dst),
      .link    (link.src),
      .replica (replica.repl),
      .port    (port.repl)
  );

  // Queue link manager, taking lane 0 from the replicator
  ltm_link_if qlink_link[LANES] ();

  assign qlink_link[0].link_valid  = link.link_valid;
  assign qlink_link[0].link_cell   = link.link_cell;
  assign qlink_link[0].link_next   = link.link_next;
  assign qlink_link[0].link_halves = link.link_halves;
  assign qlink_link[0].app_valid   = link.app_valid;
  assign qlink_link[0].app_queue   = link.app_queue;
  assign qlink_link[0].app_node    = link.app_node;
  assign qlink_link[0].app_desc    = link.app_desc;
  assign qlink_link[0].app_mask    = link.app_mask;
  assign qlink_link[0].app_marks   = link.app_marks;

  ltm_queue_link #(
      .HALF(0)
  ) u_queue_link (
      .clk      (clk),
      .rst_n    (rst_n),
      .link     (qlink_link),
      .queue    (queue.qlink),
      .cell_link(cell_link.qlink),
      .port     (port.qlink),
      .age      (age.qlink),
      .cfg      (cfg.qlink)
  );

  // Egress scheduler
  ltm_scheduler u_scheduler (
      .clk      (clk),
      .rst_n    (rst_n),
      .rx_pause (rx_pause),
      .slot     (slot.sched),
      .queue    (queue.sched),
      .egress   (egress.sched),
      .port     (port.sched),
      .sched_cfg(sched_cfg.sched),
      .age      (age.sched),
      .cfg      (cfg.sched)
  );

  // Port calendar and egress credits
  ltm_port_calendar u_port_calendar (
      .clk       (clk),
      .rst_n     (rst_n),
      .egr_credit(egr_credit),
      .slot      (slot.cal),
      .port      (port.cal),
      .cfg       (cfg.cal)
  );

  // Dequeue engine
  ltm_dequeue u_dequeue (
      .clk      (clk),
      .rst_n    (rst_n),
      .egr_valid(egr_valid),
      .egr_cell (egr_cell),
      .egr_sop  (egr_sop),
      .egr_eop  (egr_eop),
      .egr_len  (egr_len),
      .egr_tc   (egr_tc),
      .egr_ce   (egr_ce),
      .egr_tag  (egr_tag),
      .slot     (slot.deq),
      .queue    (queue.deq),
      .cell_link(cell_link.walker),
      .maint_rel(maint_rel.src),
      .chain    (chain.sink),
      .egress   (egress.deq),
      .port     (port.deq),
      .replica  (replica.deq),
      .wd       (wd.deq),
      .cfg      (cfg.deq)
  );

  // Configuration and status
  ltm_csr u_csr (
      .clk      (clk),
      .rst_n    (rst_n),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .paddr    (paddr),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .pprot    (pprot),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .irq      (irq),
      .thresh   (thresh.csr),
      .sched_cfg(sched_cfg.csr),
      .cfg      (cfg.csr),
      .qevent   (qevent.csr),
      .queue    (queue.mon),
      .wd       (wd.csr)
  );

  // PFC generator
  ltm_pfc_gen u_pfc_gen (
      .clk       (clk),
      .rst_n     (rst_n),
      .pfc_xoff  (pfc_xoff),
      .pfc_send  (pfc_send),
      .pfc_quanta(pfc_quanta),
      .pfc       (pfc.pfc),
      .thresh    (thresh.pfc),
      .cfg       (cfg.pfc)
  );

  // Head-of-queue aging
  ltm_aging u_aging (
      .clk      (clk),
      .rst_n    (rst_n),
      .age      (age.aging),
      .sched_cfg(sched_cfg.aging),
      .queue    (queue.aging),
      .egress   (egress.aging),
      .cfg      (cfg.aging)
  );

  // Pause-storm watchdog
  ltm_watchdog u_watchdog (
      .clk     (clk),
      .rst_n   (rst_n),
      .rx_pause(rx_pause),
      .queue   (queue.mon),
      .thresh  (thresh.wd),
      .wd      (wd.wd)
  );

endmodule
