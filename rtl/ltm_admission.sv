// Admission and accounting, a three-stage pipeline with one beat per lane and cycle. S1, in
// ltm_adm_parse, finds a beat's queue, group and ports, the first-beat drop causes (a packet
// on the wrong lane among them) and its settings from the live set, and starts an ECN ramp
// per port. S2 makes the threshold checks on counts that already include this cycle's
// updates, and S3 decides, charges and drives the outputs; both live in ltm_adm_pair, which
// takes the lanes in acceptance order. While S3 stalls, S2 rereads the counts every cycle.
module ltm_admission
  import ltm_pkg::*;
  import ltm_adm_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                [LANES-1:0]                enq_valid,
    output logic                [LANES-1:0]                enq_ready,
    input  cell_t               [LANES-1:0]                enq_cell,
    input  logic                [LANES-1:0]                enq_sop,
    input  logic                [LANES-1:0]                enq_eop,
    input  logic                [LANES-1:0][    LEN_W-1:0] enq_len,
    input  port_t               [LANES-1:0]                enq_src_port,
    input  logic                [LANES-1:0][    PRI_W-1:0] enq_pri,
    input  logic                [LANES-1:0][  CLASS_W-1:0] enq_tc,
    input  logic                [LANES-1:0][NUM_PORTS-1:0] enq_port_mask,
    input  logic                [LANES-1:0]                enq_ect,
    input  logic                [LANES-1:0]                enq_discard,
           ltm_link_if.src                                 link         [ LANES],
           ltm_release_if.src                              drop_rel     [ LANES],
           ltm_chain_if.src                                chain        [HALVES],
           ltm_queue_if.adm                                queue        [HALVES],
           ltm_qevent_if.adm                               qevent       [ LANES],
           ltm_discharge_if.adm                            discharge,
           ltm_port_if.adm                                 port,
           ltm_thresh_if.adm                               thresh,
           ltm_pfc_if.adm                                  pfc,
           ltm_age_if.adm                                  age,
           ltm_replica_if.adm                              replica,
           ltm_wd_if.adm                                   wd,
           ltm_cfg_if.adm                                  cfg
);

  localparam int unsigned COUNT_W = $clog2(NUM_PORTS + 1);

  typedef logic [COUNT_W-1:0] replica_count_t;

  // Dynamic limit for the PFC generator, all ones for no limit or past the count width
  localparam int unsigned SHIFT_MAX = int'(ALPHA_MAX);
  localparam int unsigned ALPHA_ONE = 7;

  typedef logic [OCC_W+SHIFT_MAX-1:0] scaled_t;

  function automatic occ_t dynamic_limit(input alpha_t code, input occ_t pool, input occ_t used);
    occ_t    free;
    scaled_t scaled;
    if (code > ALPHA_MAX) return '1;
    if (used >= pool) return '0;
    free   = pool - used;
    scaled = (scaled_t'(free) << code) >> ALPHA_ONE;
    return (scaled > scaled_t'({OCC_W{1'b1}})) ? '1 : occ_t'(scaled);
  endfunction

  // Departures of every half
  logic          [HALVES-1:0]                  pop_valid;
  queue_t        [HALVES-1:0]                  pop_queue;
  logic          [HALVES-1:0][      LEN_W-1:0] pop_len;
  logic          [HALVES-1:0]                  pop_mcast;
  group_t        [HALVES-1:0]                  pop_group;

  // S1 of every lane
  logic          [ LANES-1:0]                  lane_s1_valid;
  parsed_beat_t  [ LANES-1:0]                  lane_s1;
  ramps_t        [ LANES-1:0]                  lane_s1_ramps;
  logic          [ LANES-1:0][  NUM_PORTS-1:0] parse_pending;
  logic          [ LANES-1:0][NUM_CLASSES-1:0] ramp_class_sel;
  occ_t          [ LANES-1:0][  NUM_PORTS-1:0] ramp_counts;
  logic          [ LANES-1:0]                  skid_ready;
  logic                                        lanes_ready;
  logic                                        s2_ready;
  logic          [ LANES-1:0]                  lane_s2_valid;
  logic                                        s2_valid;
  checked_beat_t [ LANES-1:0]                  lane_s2;
  logic                                        commit;

  assign lanes_ready = &skid_ready;
  assign s2_valid = |lane_s2_valid;
  assign s2_ready = !s2_valid || commit;

  for (genvar l = 0; l < LANES; l++) begin : g_parse
    ltm_adm_parse #(
        .LANE(l)
    ) u_parse (
        .clk             (clk),
        .rst_n           (rst_n),
        .init_done       (cfg.init_done),
        .enq_valid       (enq_valid[l]),
        .enq_ready       (enq_ready[l]),
        .skid_ready      (skid_ready[l]),
        .lanes_ready     (lanes_ready),
        .row_valid       (|enq_valid),
        .enq_cell        (enq_cell[l]),
        .enq_sop         (enq_sop[l]),
        .enq_eop         (enq_eop[l]),
        .enq_len         (enq_len[l]),
        .enq_src_port    (enq_src_port[l]),
        .enq_pri         (enq_pri[l]),
        .enq_tc          (enq_tc[l]),
        .enq_port_mask   (enq_port_mask[l]),
        .enq_ect         (enq_ect[l]),
        .enq_discard     (enq_discard[l]),
        .port_up         (port.up),
        .egress_pool     (thresh.egress_pool),
        .ingress_pool    (thresh.ingress_pool),
        .q_min           (thresh.q_min),
        .q_alpha         (thresh.q_alpha),
        .ecn_kmin        (thresh.ecn_kmin),
        .ecn_kmax        (thresh.ecn_kmax),
        .ecn_pmax        (thresh.ecn_pmax),
        .ecn_slope       (thresh.ecn_slope),
        .ecn_enable      (thresh.ecn_enable),
        .ecn_drop        (thresh.ecn_drop),
        .g_alpha         (thresh.g_alpha),
        .g_headroom      (thresh.g_headroom),
        .mc_id_pool      (thresh.mc_id_pool),
        .g_mc_id_limit   (thresh.g_mc_id_limit),
        .g_mc_id_headroom(thresh.g_mc_id_headroom),
        .lossless        (thresh.lossless),
        .pending_ports   (parse_pending[l]),
        .ramp_class_sel  (ramp_class_sel[l]),
        .ramp_counts     (ramp_counts[l]),
        .s2_ready        (s2_ready),
        .s1_valid        (lane_s1_valid[l]),
        .s1              (lane_s1[l]),
        .s1_ramps        (lane_s1_ramps[l])
    );
  end

  // Counts of every lane's beats
  occ_t           [    LANES-1:0]                  ahead_q_resv;
  occ_t           [    LANES-1:0]                  ahead_q_shared;
  leave_t         [    LANES-1:0]                  ahead_q_leave;
  occ_t           [    LANES-1:0]                  ahead_g_shared;
  occ_t           [    LANES-1:0]                  ahead_g_headroom;
  leave_t         [    LANES-1:0]                  ahead_g_leave;
  occ_t           [    LANES-1:0][  NUM_PORTS-1:0] ahead_mc_shared;
  leave_t         [    LANES-1:0][  NUM_PORTS-1:0] ahead_mc_leave;
  occ_t           [    LANES-1:0]                  hold_q_resv;
  occ_t           [    LANES-1:0]                  hold_q_shared;
  leave_t         [    LANES-1:0]                  hold_q_leave;
  occ_t           [    LANES-1:0]                  hold_g_shared;
  occ_t           [    LANES-1:0]                  hold_g_headroom;
  leave_t         [    LANES-1:0]                  hold_g_leave;
  occ_t           [    LANES-1:0][  NUM_PORTS-1:0] hold_mc_shared;
  leave_t         [    LANES-1:0][  NUM_PORTS-1:0] hold_mc_leave;
  occ_t                                            egress_use;
  occ_t                                            ingress_use;
  pool_cells_t                                     ahead_e_leave;
  leave_t                                          ahead_i_leave;
  pool_cells_t                                     hold_e_leave;
  leave_t                                          hold_i_leave;

  // Decisions of every lane
  logic           [    LANES-1:0]                  lane_charge_valid;
  logic           [    LANES-1:0][  NUM_PORTS-1:0] lane_charge_ports;
  logic           [    LANES-1:0][    CLASS_W-1:0] lane_charge_class;
  group_t         [    LANES-1:0]                  lane_charge_group;
  cells_t         [    LANES-1:0]                  lane_charge_resv;
  cells_t         [    LANES-1:0]                  lane_charge_over;
  logic           [    LANES-1:0]                  lane_charge_headroom;
  pool_cells_t    [    LANES-1:0]                  lane_charge_egress;
  replica_count_t [    LANES-1:0]                  lane_charge_ids;
  logic           [    LANES-1:0]                  lane_charge_id_headroom;
  logic           [    LANES-1:0]                  lane_reverse_valid;
  logic           [    LANES-1:0][  NUM_PORTS-1:0] lane_reverse_ports;
  logic           [    LANES-1:0][    CLASS_W-1:0] lane_reverse_class;
  logic           [    LANES-1:0][NUM_CLASSES-1:0] lane_reverse_class_sel;
  group_t         [    LANES-1:0]                  lane_reverse_group;
  cells_t         [    LANES-1:0]                  lane_reverse_cells;
  cells_t         [    LANES-1:0]                  lane_reverse_resv;
  cells_t         [    LANES-1:0]                  lane_reverse_over;
  replica_count_t [    LANES-1:0]                  lane_reverse_ids;
  outcome_t       [    LANES-1:0]                  decided;
  logic           [    LANES-1:0]                  decided_case;
  replica_count_t [    LANES-1:0]                  id_room;
  replica_count_t [    LANES-1:0]                  id_headroom_room;
  replica_count_t [    LANES-1:0]                  ahead_pair_ids;
  replica_count_t [    LANES-1:0]                  hold_pair_ids;
  logic           [    LANES-1:0][  NUM_PORTS-1:0] busy_ports;
  logic           [    LANES-1:0][     HALVES-1:0] chain_halves;
  // Read only by the bound checkers
  /* verilator lint_off UNUSEDSIGNAL */
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-but-set-variable"
  logic           [    LANES-1:0]                  failure_held;
  prob_t          [NUM_PORTS-1:0]                  lfsr;
`pragma diagnostic pop
  /* verilator lint_on UNUSEDSIGNAL */

  ltm_link_if lane_link[LANES] ();
  ltm_release_if lane_drop[LANES] ();
  ltm_chain_if lane_chain[LANES] ();
  ltm_qevent_if lane_qevent[LANES] ();

  ltm_adm_pair #(
      .COUNT_W    (COUNT_W),
      .AVAILABLE_W(replica.AVAILABLE_W)
  ) u_pair (
      .clk               (clk),
      .rst_n             (rst_n),
      .s1_valid          (lane_s1_valid),
      .s1                (lane_s1),
      .s1_ramps          (lane_s1_ramps),
      .s2_ready          (s2_ready),
      .ahead_q_resv      (ahead_q_resv),
      .ahead_q_shared    (ahead_q_shared),
      .ahead_q_leave     (ahead_q_leave),
      .ahead_g_shared    (ahead_g_shared),
      .ahead_g_headroom  (ahead_g_headroom),
      .ahead_g_leave     (ahead_g_leave),
      .ahead_mc_shared   (ahead_mc_shared),
      .ahead_mc_leave    (ahead_mc_leave),
      .hold_q_resv       (hold_q_resv),
      .hold_q_shared     (hold_q_shared),
      .hold_q_leave      (hold_q_leave),
      .hold_g_shared     (hold_g_shared),
      .hold_g_headroom   (hold_g_headroom),
      .hold_g_leave      (hold_g_leave),
      .hold_mc_shared    (hold_mc_shared),
      .hold_mc_leave     (hold_mc_leave),
      .egress_use        (egress_use),
      .ingress_use       (ingress_use),
      .ahead_e_leave     (ahead_e_leave),
      .ahead_i_leave     (ahead_i_leave),
      .hold_e_leave      (hold_e_leave),
      .hold_i_leave      (hold_i_leave),
      .storm             (wd.storm),
      .id_room           (id_room),
      .id_headroom_room  (id_headroom_room),
      .replica_available (replica.available),
      .now               (age.now),
      .commit            (commit),
      .s2_valid          (lane_s2_valid),
      .s2                (lane_s2),
      .decided           (decided),
      .decided_case      (decided_case),
      .lfsr              (lfsr),
      .ahead_pair_ids    (ahead_pair_ids),
      .hold_pair_ids     (hold_pair_ids),
      .charge_valid      (lane_charge_valid),
      .charge_ports      (lane_charge_ports),
      .charge_class      (lane_charge_class),
      .charge_group      (lane_charge_group),
      .charge_resv       (lane_charge_resv),
      .charge_over       (lane_charge_over),
      .charge_headroom   (lane_charge_headroom),
      .charge_egress     (lane_charge_egress),
      .charge_ids        (lane_charge_ids),
      .charge_id_headroom(lane_charge_id_headroom),
      .reverse_valid     (lane_reverse_valid),
      .reverse_ports     (lane_reverse_ports),
      .reverse_class     (lane_reverse_class),
      .reverse_class_sel (lane_reverse_class_sel),
      .reverse_group     (lane_reverse_group),
      .reverse_cells     (lane_reverse_cells),
      .reverse_resv      (lane_reverse_resv),
      .reverse_over      (lane_reverse_over),
      .reverse_ids       (lane_reverse_ids),
      .link              (lane_link),
      .drop_rel          (lane_drop),
      .chain             (lane_chain),
      .qevent            (lane_qevent),
      .reserve_valid     (replica.reserve_valid),
      .reserve_count     (replica.reserve_count),
      .cancel_valid      (replica.cancel_valid),
      .cancel_count      (replica.cancel_count),
      .event_pulse       (cfg.adm_event),
      .busy_ports        (busy_ports),
      .chain_halves      (chain_halves),
      .failure_held      (failure_held)
  );

  // Read selects of every lane's beats, from S1 and from S2
  queue_t [LANES-1:0]                  ahead_queue;
  group_t [LANES-1:0]                  ahead_group;
  logic   [LANES-1:0][ NUM_QUEUES-1:0] ahead_queue_sel;
  logic   [LANES-1:0][ NUM_GROUPS-1:0] ahead_group_sel;
  logic   [LANES-1:0][NUM_CLASSES-1:0] ahead_class_sel;
  queue_t [LANES-1:0]                  hold_queue;
  group_t [LANES-1:0]                  hold_group;
  logic   [LANES-1:0][ NUM_QUEUES-1:0] hold_queue_sel;
  logic   [LANES-1:0][ NUM_GROUPS-1:0] hold_group_sel;
  logic   [LANES-1:0][NUM_CLASSES-1:0] hold_class_sel;
  ids_t   [LANES-1:0]                  ahead_id_limit;
  ids_t   [LANES-1:0]                  ahead_id_headroom;
  ids_t   [LANES-1:0]                  ahead_id_pool;
  ids_t   [LANES-1:0]                  hold_id_limit;
  ids_t   [LANES-1:0]                  hold_id_headroom;
  ids_t   [LANES-1:0]                  hold_id_pool;

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      ahead_queue[l]       = lane_s1[l].dest;
      ahead_group[l]       = {lane_s1[l].src_port, lane_s1[l].pri};
      ahead_queue_sel[l]   = lane_s1[l].dest_sel;
      ahead_group_sel[l]   = lane_s1[l].group_sel;
      ahead_class_sel[l]   = lane_s1[l].class_sel;
      hold_queue[l]        = lane_s2[l].beat.dest;
      hold_group[l]        = {lane_s2[l].beat.src_port, lane_s2[l].beat.pri};
      hold_queue_sel[l]    = lane_s2[l].beat.dest_sel;
      hold_group_sel[l]    = lane_s2[l].beat.group_sel;
      hold_class_sel[l]    = lane_s2[l].beat.class_sel;
      ahead_id_limit[l]    = lane_s1[l].setting.id_limit;
      ahead_id_headroom[l] = lane_s1[l].setting.id_headroom;
      ahead_id_pool[l]     = lane_s1[l].setting.id_pool;
      hold_id_limit[l]     = lane_s2[l].beat.setting.id_limit;
      hold_id_headroom[l]  = lane_s2[l].beat.setting.id_headroom;
      hold_id_pool[l]      = lane_s2[l].beat.setting.id_pool;
    end
  end

  // Occupancy counters
  ltm_adm_counters u_counters (
      .clk              (clk),
      .rst_n            (rst_n),
      .commit           (commit),
      .charge_valid     (lane_charge_valid),
      .charge_ports     (lane_charge_ports),
      .charge_class     (lane_charge_class),
      .charge_group     (lane_charge_group),
      .charge_resv      (lane_charge_resv),
      .charge_over      (lane_charge_over),
      .charge_headroom  (lane_charge_headroom),
      .charge_egress    (lane_charge_egress),
      .reverse_valid    (lane_reverse_valid),
      .reverse_ports    (lane_reverse_ports),
      .reverse_class    (lane_reverse_class),
      .reverse_class_sel(lane_reverse_class_sel),
      .reverse_group    (lane_reverse_group),
      .reverse_cells    (lane_reverse_cells),
      .reverse_resv     (lane_reverse_resv),
      .reverse_over     (lane_reverse_over),
      .pop_in_valid     (pop_valid),
      .pop_in_queue     (pop_queue),
      .pop_in_len       (pop_len),
      .discharge_valid  (discharge.valid),
      .discharge_tag    (discharge.tag),
      .ahead_queue      (ahead_queue),
      .ahead_group      (ahead_group),
      .ahead_queue_sel  (ahead_queue_sel),
      .ahead_group_sel  (ahead_group_sel),
      .ahead_class_sel  (ahead_class_sel),
      .ahead_q_resv     (ahead_q_resv),
      .ahead_q_shared   (ahead_q_shared),
      .ahead_q_leave    (ahead_q_leave),
      .ahead_g_shared   (ahead_g_shared),
      .ahead_g_headroom (ahead_g_headroom),
      .ahead_g_leave    (ahead_g_leave),
      .ahead_mc_shared  (ahead_mc_shared),
      .ahead_mc_leave   (ahead_mc_leave),
      .hold_queue       (hold_queue),
      .hold_group       (hold_group),
      .hold_queue_sel   (hold_queue_sel),
      .hold_group_sel   (hold_group_sel),
      .hold_class_sel   (hold_class_sel),
      .hold_q_resv      (hold_q_resv),
      .hold_q_shared    (hold_q_shared),
      .hold_q_leave     (hold_q_leave),
      .hold_g_shared    (hold_g_shared),
      .hold_g_headroom  (hold_g_headroom),
      .hold_g_leave     (hold_g_leave),
      .hold_mc_shared   (hold_mc_shared),
      .hold_mc_leave    (hold_mc_leave),
      .ramp_class_sel   (ramp_class_sel),
      .ramp_counts      (ramp_counts),
      .egress_use       (egress_use),
      .ingress_use      (ingress_use),
      .ahead_e_leave    (ahead_e_leave),
      .ahead_i_leave    (ahead_i_leave),
      .hold_e_leave     (hold_e_leave),
      .hold_i_leave     (hold_i_leave),
      .scan_group       (pfc.scan_group),
      .scan_shared      (pfc.scan_shared),
      .scan_headroom    (pfc.scan_headroom),
      .stat_queue       (cfg.stat_queue),
      .stat_group       (cfg.stat_group),
      .stat_q_mark_clear(cfg.stat_q_mark_clear),
      .stat_g_mark_clear(cfg.stat_g_mark_clear),
      .stat_q_resv      (cfg.stat_q_resv),
      .stat_q_shared    (cfg.stat_q_shared),
      .stat_g_resv      (cfg.stat_g_resv),
      .stat_g_shared    (cfg.stat_g_shared),
      .stat_g_headroom  (cfg.stat_g_headroom),
      .stat_q_watermark (cfg.stat_q_watermark),
      .stat_g_watermark (cfg.stat_g_watermark)
  );

  assign thresh.egress_used  = egress_use;
  assign thresh.ingress_used = ingress_use;

  // Replica ids per group
  ids_t [LANES-1:0] arr_ids;
  ids_t [LANES-1:0] arr_id_room;
  ids_t [LANES-1:0] arr_id_headroom;

  ltm_adm_ids #(
      .COUNT_W(COUNT_W)
  ) u_ids (
      .clk                (clk),
      .rst_n              (rst_n),
      .commit             (commit),
      .charge_valid       (lane_charge_valid),
      .charge_group       (lane_charge_group),
      .charge_ids         (lane_charge_ids),
      .charge_id_headroom (lane_charge_id_headroom),
      .reverse_valid      (lane_reverse_valid),
      .reverse_group      (lane_reverse_group),
      .reverse_ids        (lane_reverse_ids),
      .pop_in_valid       (pop_valid & pop_mcast),
      .pop_in_group       (pop_group),
      .load_ahead         (s2_ready),
      .ahead_group        (ahead_group),
      .ahead_group_sel    (ahead_group_sel),
      .ahead_limit        (ahead_id_limit),
      .ahead_headroom_size(ahead_id_headroom),
      .ahead_pool         (ahead_id_pool),
      .ahead_pair_ids     (ahead_pair_ids),
      .hold_group_sel     (hold_group_sel),
      .hold_limit         (hold_id_limit),
      .hold_headroom_size (hold_id_headroom),
      .hold_pool          (hold_id_pool),
      .hold_pair_ids      (hold_pair_ids),
      .room               (id_room),
      .headroom_room      (id_headroom_room),
      .arr_ids            (arr_ids),
      .arr_id_room        (arr_id_room),
      .arr_id_headroom    (arr_id_headroom),
      .scan_group         (pfc.scan_group),
      .scan_limit         (thresh.g_mc_id_limit[pfc.scan_group]),
      .live_pool          (thresh.mc_id_pool),
      .scan_ids           (pfc.scan_ids),
      .scan_id_room       (pfc.scan_id_room),
      .scan_id_headroom   (pfc.scan_id_headroom),
      .stat_group         (cfg.stat_group),
      .stat_ids           (cfg.stat_g_ids),
      .stat_id_headroom   (cfg.stat_g_id_headroom),
      .ids_used           (thresh.mc_ids_used)
  );

  // PFC arrival of every lane, counts after the charge without this cycle's departures. A
  // lane's ingress pool use holds the packet of the lane before at its largest charge, as its
  // check did.
  occ_t [LANES-1:0] arrival_shared;
  occ_t [LANES-1:0] arrival_headroom;
  occ_t [LANES-1:0] arrival_limit;

  // Lane 1's outcome is selected late by lane 0's decision, so its limit is formed for both
  // outcomes and the select comes after them
  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      occ_t shared_add;
      occ_t headroom_add;
      occ_t case_limit[2];
      shared_add = decided[l].headroom ? '0 : occ_t'(decided[l].over);
      headroom_add = decided[l].headroom ? occ_t'(decided[l].over) : '0;
      arrival_shared[l] = decided[l].seen_g_shared + shared_add;
      arrival_headroom[l] = decided[l].seen_g_headroom + headroom_add;
      for (int unsigned c = 0; c < 2; c++) begin
        occ_t case_add;
        case_add = lane_s2[l].outcome[c].headroom ? '0 : occ_t'(lane_s2[l].outcome[c].over);
        case_limit[c] = dynamic_limit(
          lane_s2[l].beat.setting.g_alpha,
          lane_s2[l].beat.setting.ingress_pool,
          lane_s2[l].outcome[c].seen_ingress_use + case_add
        );
      end
      arrival_limit[l] = case_limit[decided_case[l]];
    end
  end

  assign pfc.arr_valid = commit ? lane_charge_valid : '0;
  assign pfc.arr_group = lane_charge_group;
  assign pfc.arr_shared = arrival_shared;
  assign pfc.arr_headroom = arrival_headroom;
  assign pfc.arr_limit = arrival_limit;
  assign pfc.arr_ids = arr_ids;
  assign pfc.arr_id_room = arr_id_room;
  assign pfc.arr_id_headroom = arr_id_headroom;

  // PFC scan, on the live set
  assign pfc.scan_limit = dynamic_limit(
      thresh.g_alpha[pfc.scan_group], thresh.ingress_pool, ingress_use
  );

  // Idle report, from first beats that can still be admitted and admitted packets in S3
  logic [NUM_PORTS-1:0] pending;

  always_comb begin
    pending = '0;
    for (int unsigned l = 0; l < LANES; l++) begin
      pending = pending | parse_pending[l] | busy_ports[l] | admissible_ports(
          lane_s2_valid[l], lane_s2[l].beat.sop, lane_s2[l].beat.drop_event, lane_s2[l].beat.ports);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port.adm_idle <= '1;
    end else begin
      port.adm_idle <= ~pending;
    end
  end

  // Lane and half interfaces
  for (genvar h = 0; h < HALVES; h++) begin : g_half
    assign pop_valid[h] = queue[h].done_valid;
    assign pop_queue[h] = queue[h].done_queue;
    assign pop_len[h]   = queue[h].done_desc.len;
    assign pop_mcast[h] = queue[h].done_desc.mcast;
    assign pop_group[h] = {queue[h].done_desc.src_port, queue[h].done_desc.pri};
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane_port
    assign link[l].link_valid      = lane_link[l].link_valid;
    assign link[l].link_cell       = lane_link[l].link_cell;
    assign link[l].link_next       = lane_link[l].link_next;
    assign link[l].link_halves     = lane_link[l].link_halves;
    assign link[l].app_valid       = lane_link[l].app_valid;
    assign link[l].app_queue       = lane_link[l].app_queue;
    assign link[l].app_node        = lane_link[l].app_node;
    assign link[l].app_desc        = lane_link[l].app_desc;
    assign link[l].app_mask        = lane_link[l].app_mask;
    assign link[l].app_marks       = lane_link[l].app_marks;
    assign drop_rel[l].valid       = lane_drop[l].valid;
    assign drop_rel[l].ptr         = lane_drop[l].ptr;
    assign drop_rel[l].tag         = lane_drop[l].tag;
    assign drop_rel[l].charged     = lane_drop[l].charged;
    assign lane_drop[l].ready      = drop_rel[l].ready;
    assign lane_drop[l].mcast_hold = drop_rel[l].mcast_hold;
    assign qevent[l].dec_valid     = lane_qevent[l].dec_valid;
    assign qevent[l].dec_class     = lane_qevent[l].dec_class;
    assign qevent[l].dec_kept      = lane_qevent[l].dec_kept;
    assign qevent[l].dec_threshold = lane_qevent[l].dec_threshold;
    assign qevent[l].dec_lossless  = lane_qevent[l].dec_lossless;
    assign qevent[l].dec_stream    = lane_qevent[l].dec_stream;
    assign qevent[l].dec_down      = lane_qevent[l].dec_down;
    assign qevent[l].dec_storm     = lane_qevent[l].dec_storm;
    assign qevent[l].dec_len       = lane_qevent[l].dec_len;
    assign qevent[l].dec_ce        = lane_qevent[l].dec_ce;
    assign qevent[l].fail_valid    = lane_qevent[l].fail_valid;
    assign qevent[l].fail_class    = lane_qevent[l].fail_class;
    assign qevent[l].fail_ports    = lane_qevent[l].fail_ports;
    assign qevent[l].fail_len      = lane_qevent[l].fail_len;
  end

  // Failed packets to the walker of a half that took their cell links. A lane keeps its own
  // half where it can, so the lanes rarely meet, and where they do lane 0 goes first and lane
  // 1 waits in its hand-off. A lane whose offer was refused keeps the half until it is taken,
  // so the offer stays stable.
  logic   [ LANES-1:0]             lane_chain_valid;
  cell_t  [ LANES-1:0]             lane_chain_head;
  cells_t [ LANES-1:0]             lane_chain_cells;
  tag_t   [ LANES-1:0]             lane_chain_tag;
  lane_t  [ LANES-1:0]             lane_chain_lane;
  logic   [ LANES-1:0]             lane_chain_ready;
  half_t  [ LANES-1:0]             chain_target;
  logic   [ LANES-1:0][HALVES-1:0] chain_grant;
  logic   [HALVES-1:0]             half_chain_ready;
  logic   [HALVES-1:0]             chain_waiting;
  logic   [HALVES-1:0][ LANES-1:0] chain_owner;

  for (genvar l = 0; l < LANES; l++) begin : g_lane_chain
    assign lane_chain_valid[l] = lane_chain[l].valid;
    assign lane_chain_head[l]  = lane_chain[l].head;
    assign lane_chain_cells[l] = lane_chain[l].cells;
    assign lane_chain_tag[l]   = lane_chain[l].tag;
    assign lane_chain_lane[l]  = lane_chain[l].lane;
    assign lane_chain[l].ready = lane_chain_ready[l];
  end

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      chain_target[l] = chain_halves[l][l%HALVES] ? half_t'(l % HALVES) : half_t'((l + 1) % HALVES);
    end
    for (int unsigned h = 0; h < HALVES; h++) begin
      logic taken;
      taken = 1'b0;
      for (int unsigned l = 0; l < LANES; l++) begin
        chain_grant[l][h] = !taken && lane_chain_valid[l] && chain_target[l] == half_t'(h)
            && (!chain_waiting[h] || chain_owner[h][l]);
        taken = taken || chain_grant[l][h];
      end
    end
    for (int unsigned l = 0; l < LANES; l++) begin
      lane_chain_ready[l] = |(chain_grant[l] & half_chain_ready);
    end
  end

  for (genvar h = 0; h < HALVES; h++) begin : g_chain
    always_comb begin
      chain[h].valid = 1'b0;
      chain[h].head  = '0;
      chain[h].cells = '0;
      chain[h].tag   = '0;
      chain[h].lane  = '0;
      for (int unsigned l = 0; l < LANES; l++) begin
        if (chain_grant[l][h]) begin
          chain[h].valid = 1'b1;
          chain[h].head  = lane_chain_head[l];
          chain[h].cells = lane_chain_cells[l];
          chain[h].tag   = lane_chain_tag[l];
          chain[h].lane  = lane_chain_lane[l];
        end
      end
    end

    assign half_chain_ready[h] = chain[h].ready;
  end

  if (LANES > 1) begin : g_chain_hold
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        chain_waiting <= '0;
      end else begin
        for (int unsigned h = 0; h < HALVES; h++) begin
          chain_waiting[h] <= 1'b0;
          for (int unsigned l = 0; l < LANES; l++) begin
            if (chain_grant[l][h] && !half_chain_ready[h]) chain_waiting[h] <= 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int unsigned h = 0; h < HALVES; h++) begin
        for (int unsigned l = 0; l < LANES; l++) begin
          chain_owner[h][l] <= chain_grant[l][h];
        end
      end
    end
  end else begin : g_chain_single
    assign chain_waiting = '0;
    assign chain_owner   = '1;
  end

endmodule
