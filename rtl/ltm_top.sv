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
    input  logic  [LANES-1:0]                enq_valid,
    output logic  [LANES-1:0]                enq_ready,
    input  cell_t [LANES-1:0]                enq_cell,
    input  logic  [LANES-1:0]                enq_sop,
    input  logic  [LANES-1:0]                enq_eop,
    input  logic  [LANES-1:0][    LEN_W-1:0] enq_len,
    input  logic  [LANES-1:0][   PORT_W-1:0] enq_src_port,
    input  logic  [LANES-1:0][    PRI_W-1:0] enq_pri,
    input  logic  [LANES-1:0][  CLASS_W-1:0] enq_tc,
    input  logic  [LANES-1:0][NUM_PORTS-1:0] enq_port_mask,
    input  logic  [LANES-1:0]                enq_ect,
    input  logic  [LANES-1:0]                enq_discard,

    // Read address, at most one port of each half per cycle
    output logic  [NUM_PORTS-1:0]              egr_valid,
    output cell_t [   HALVES-1:0]              egr_cell,
    output logic  [   HALVES-1:0]              egr_sop,
    output logic  [   HALVES-1:0]              egr_eop,
    output logic  [   HALVES-1:0][  LEN_W-1:0] egr_len,
    output logic  [   HALVES-1:0][CLASS_W-1:0] egr_tc,
    output logic  [   HALVES-1:0]              egr_ce,
    output logic  [   HALVES-1:0][  TAG_W-1:0] egr_tag,

    // Credit
    input logic [NUM_PORTS-1:0] egr_credit,

    // Release, one per lane
    input logic  [LANES-1:0]            rel_valid,
    input cell_t [LANES-1:0]            rel_cell,
    input logic  [LANES-1:0][TAG_W-1:0] rel_tag,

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

  // Interface instances per dequeue half. The register block and the admission see one
  // merged view of the settings and port state, which in the one-lane build is the half's
  // own instance, so VIEWS is 1 there and HALVES + 1 in the two-lane build.
  localparam int unsigned VIEWS = HALVES > 1 ? HALVES + 1 : 1;
  localparam int unsigned MERGED = VIEWS - 1;

  typedef tag_t [LANES-1:0] lane_tags_t;

  ltm_link_if adm_link[LANES] ();
  ltm_link_if link[LANES] ();
  ltm_replica_if replica ();
  ltm_replica_take_if replica_take[LANES] ();
  ltm_id_return_if id_return[HALVES] ();
  ltm_release_if drop_rel[LANES] ();
  ltm_discharge_if discharge ();
  ltm_thresh_if thresh ();
  ltm_sched_cfg_if sched_cfg ();
  ltm_pfc_if pfc ();
  ltm_qevent_if qevent[LANES] ();
  ltm_wd_if wd ();

  ltm_queue_if queue[HALVES] ();
  ltm_cell_link_if cell_link[HALVES] ();
  ltm_release_if maint_rel[HALVES] ();
  ltm_chain_if chain[HALVES] ();
  ltm_slot_if slot[HALVES] ();
  ltm_egress_if egress[HALVES] ();
  ltm_age_if age[HALVES] ();
  ltm_cfg_if cfg[VIEWS] ();
  ltm_port_if port[VIEWS] ();
  ltm_port_if repl_port[LANES] ();

  logic [NUM_PORTS-1:0] half_egr_valid[HALVES];
  logic [NUM_PORTS-1:0] lane_repl_idle[LANES];

  // Cell pointer manager
  ltm_cell_pool u_cell_pool (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_valid(alloc_valid),
      .alloc_ready(alloc_ready),
      .alloc_cell (alloc_cell),
      .rel_valid  (rel_valid),
      .rel_cell   (rel_cell),
      // Cast to tag_t so that the type stays visible here for the bound checkers
      .rel_tag    (lane_tags_t'(rel_tag)),
      .drop_rel   (drop_rel),
      .maint_rel  (maint_rel),
      .discharge  (discharge.pool),
      .cfg        (cfg[MERGED].pool)
  );

  assign init_done = cfg[MERGED].init_done;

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
      .link         (adm_link),
      .drop_rel     (drop_rel),
      .chain        (chain),
      .queue        (queue),
      .qevent       (qevent),
      .discharge    (discharge.adm),
      .port         (port[MERGED].adm),
      .thresh       (thresh.adm),
      .pfc          (pfc.adm),
      .age          (age[0].adm),
      .replica      (replica.adm),
      .wd           (wd.adm),
      .cfg          (cfg[MERGED].adm)
  );

  // Replica id list
  ltm_replica_ids u_replica_ids (
      .clk    (clk),
      .rst_n  (rst_n),
      .replica(replica.repl),
      .take   (replica_take),
      .ret    (id_return)
  );

  // Multicast replicators, one per lane
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    ltm_mc_replicator #(
        .LANE(l)
    ) u_mc_replicator (
        .clk     (clk),
        .rst_n   (rst_n),
        .adm_link(adm_link[l].dst),
        .link    (link[l].src),
        .take    (replica_take[l].repl),
        .port    (repl_port[l].repl)
    );

    assign lane_repl_idle[l] = repl_port[l].repl_idle;
  end

  // A port is idle for replication while no lane holds a replica for it
  always_comb begin
    port[MERGED].repl_idle = '1;
    for (int unsigned l = 0; l < LANES; l++) begin
      port[MERGED].repl_idle &= lane_repl_idle[l];
    end
  end

  // Dequeue side, one per half
  for (genvar h = 0; h < HALVES; h++) begin : g_half
    // Queue link manager
    ltm_queue_link #(
        .HALF(h)
    ) u_queue_link (
        .clk      (clk),
        .rst_n    (rst_n),
        .link     (link),
        .queue    (queue[h].qlink),
        .cell_link(cell_link[h].qlink),
        .port     (port[h].qlink),
        .age      (age[h].qlink),
        .cfg      (cfg[h].qlink)
    );

    // Egress scheduler
    ltm_scheduler #(
        .HALF(h)
    ) u_scheduler (
        .clk      (clk),
        .rst_n    (rst_n),
        .rx_pause (rx_pause),
        .slot     (slot[h].sched),
        .queue    (queue[h].sched),
        .egress   (egress[h].sched),
        .port     (port[h].sched),
        .sched_cfg(sched_cfg.sched),
        .age      (age[h].sched),
        .cfg      (cfg[h].sched)
    );

    // Port calendar and egress credits
    ltm_port_calendar #(
        .HALF(h)
    ) u_port_calendar (
        .clk       (clk),
        .rst_n     (rst_n),
        .egr_credit(egr_credit),
        .slot      (slot[h].cal),
        .port      (port[h].cal),
        .cfg       (cfg[h].cal)
    );

    // Dequeue engine
    ltm_dequeue #(
        .HALF(h)
    ) u_dequeue (
        .clk      (clk),
        .rst_n    (rst_n),
        .egr_valid(half_egr_valid[h]),
        .egr_cell (egr_cell[h]),
        .egr_sop  (egr_sop[h]),
        .egr_eop  (egr_eop[h]),
        .egr_len  (egr_len[h]),
        .egr_tc   (egr_tc[h]),
        .egr_ce   (egr_ce[h]),
        .egr_tag  (egr_tag[h]),
        .slot     (slot[h].deq),
        .queue    (queue[h].deq),
        .cell_link(cell_link[h].walker),
        .maint_rel(maint_rel[h].src),
        .chain    (chain[h].sink),
        .egress   (egress[h].deq),
        .port     (port[h].deq),
        .ret      (id_return[h].deq),
        .wd       (wd.deq),
        .cfg      (cfg[h].deq)
    );

    // Head-of-queue aging
    ltm_aging #(
        .HALF(h)
    ) u_aging (
        .clk      (clk),
        .rst_n    (rst_n),
        .age      (age[h].aging),
        .sched_cfg(sched_cfg.aging),
        .queue    (queue[h].aging),
        .egress   (egress[h].aging),
        .cfg      (cfg[h].aging)
    );
  end

  // Read addresses, each half drives zero on the other half's ports
  always_comb begin
    egr_valid = '0;
    for (int unsigned h = 0; h < HALVES; h++) begin
      egr_valid |= half_egr_valid[h];
    end
  end

  // Settings into each half and status out of the halves
  if (HALVES > 1) begin : g_merge
    logic stat_half;

    for (genvar h = 0; h < HALVES; h++) begin : g_copy
      assign cfg[h].mode         = cfg[MERGED].mode;
      assign cfg[h].port_enable  = cfg[MERGED].port_enable;
      assign cfg[h].credit_depth = cfg[MERGED].credit_depth;
      assign cfg[h].dwrr_weight  = cfg[MERGED].dwrr_weight;
      assign cfg[h].dwrr_quantum = cfg[MERGED].dwrr_quantum;
      assign cfg[h].flush_valid  = cfg[MERGED].flush_valid;
      assign cfg[h].flush_queue  = cfg[MERGED].flush_queue;
      assign cfg[h].stat_queue   = cfg[MERGED].stat_queue;
      assign cfg[h].init_done    = cfg[MERGED].init_done;

      assign port[h].adm_idle    = port[MERGED].adm_idle;
      assign port[h].repl_idle   = port[MERGED].repl_idle;
    end

    assign cfg[MERGED].drained      = cfg[0].drained | cfg[1].drained;
    assign cfg[MERGED].credit_over  = cfg[0].credit_over | cfg[1].credit_over;
    assign cfg[MERGED].credit_early = cfg[0].credit_early | cfg[1].credit_early;
    assign cfg[MERGED].flush_done   = cfg[0].flush_done | cfg[1].flush_done;
    assign cfg[MERGED].age_event    = cfg[0].age_event | cfg[1].age_event;

    // The queue count comes from the half that holds the selected queue. It is read one
    // cycle after the selection, so the half is registered with it.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stat_half <= 1'b0;
      end else begin
        stat_half <= half_of_queue(cfg[MERGED].stat_queue);
      end
    end

    assign cfg[MERGED].stat_q_packets = stat_half ? cfg[1].stat_q_packets : cfg[0].stat_q_packets;

    assign port[MERGED].up = port[0].up | port[1].up;
  end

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
      .cfg      (cfg[MERGED].csr),
      .qevent   (qevent),
      .queue    (queue),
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
      .cfg       (cfg[MERGED].pfc)
  );

  // Pause-storm watchdog
  ltm_watchdog u_watchdog (
      .clk     (clk),
      .rst_n   (rst_n),
      .rx_pause(rx_pause),
      .queue   (queue),
      .thresh  (thresh.wd),
      .wd      (wd.wd)
  );

endmodule
