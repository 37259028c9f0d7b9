// Admission and accounting, a three-stage pipeline with one beat per cycle. S1, in
// ltm_adm_parse, finds a beat's queue, group, ports and first-beat drop causes, takes its
// settings from the live set and starts an ECN ramp per port. S2 makes the threshold checks,
// with one queue check and one ECN draw per port for multicast, on counts that already include
// this cycle's updates, and S3 decides, charges and drives the outputs. While S3 stalls, S2
// rereads the counts every cycle.
module ltm_admission
  import ltm_pkg::*;
  import ltm_adm_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                enq_valid,
    output logic                                enq_ready,
    input  cell_t                               enq_cell,
    input  logic                                enq_sop,
    input  logic                                enq_eop,
    input  logic                [    LEN_W-1:0] enq_len,
    input  port_t                               enq_src_port,
    input  logic                [    PRI_W-1:0] enq_pri,
    input  logic                [  CLASS_W-1:0] enq_tc,
    input  logic                [NUM_PORTS-1:0] enq_port_mask,
    input  logic                                enq_ect,
    input  logic                                enq_discard,
           ltm_link_if.src                      link,
           ltm_release_if.src                   drop_rel,
           ltm_chain_if.src                     chain,
           ltm_discharge_if.adm                 discharge,
           ltm_queue_if.adm                     queue,
           ltm_port_if.adm                      port,
           ltm_thresh_if.adm                    thresh,
           ltm_pfc_if.adm                       pfc,
           ltm_age_if.adm                       age,
           ltm_replica_if.adm                   replica,
           ltm_qevent_if.adm                    qevent,
           ltm_wd_if.adm                        wd,
           ltm_cfg_if.adm                       cfg
);

  typedef logic [$clog2(NUM_PORTS + 1)-1:0] replica_count_t;

  // Draw lanes, one per port, each 8,192 steps of the same sequence ahead of the one before
  localparam prob_t LFSR_TAPS = 16'hB400;
  localparam prob_t [NUM_PORTS-1:0] LFSR_SEEDS = {
    16'h5FA2, 16'h2D25, 16'h312F, 16'h0362, 16'h1AA2, 16'h718C, 16'hE27B, 16'h0001
  };

  typedef struct packed {
    parsed_beat_t         beat;
    chances_t             chances;
    logic                 fits;
    cells_t               resv;
    cells_t               over;
    logic                 headroom;
    logic                 group_fits;
    logic [NUM_PORTS-1:0] queue_ok;
    logic [NUM_PORTS-1:0] replica_fits;
    logic [NUM_PORTS-1:0] storm;
    logic [NUM_PORTS-1:0] ecn_mark;
    logic [NUM_PORTS-1:0] ecn_drop;
    occ_t                 seen_g_shared;
    occ_t                 seen_g_headroom;
    occ_t                 seen_ingress_use;
  } checked_beat_t;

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

  // S1 parse and register
  logic         [  NUM_PORTS-1:0] parse_pending;
  logic         [NUM_CLASSES-1:0] ramp_class_sel;
  occ_t                           ramp_counts     [NUM_PORTS];
  logic                           s1_valid;
  parsed_beat_t                   s1;
  ramps_t                         s1_ramps;
  logic                         s2_valid;
  logic                         s2_ready;
  logic                         commit;
  occ_t                         ahead_q_resv;
  occ_t                         ahead_q_shared;

  assign s2_ready = !s2_valid || commit;

  ltm_adm_parse u_parse (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (cfg.init_done),
      .enq_valid       (enq_valid),
      .enq_ready       (enq_ready),
      .enq_cell        (enq_cell),
      .enq_sop         (enq_sop),
      .enq_eop         (enq_eop),
      .enq_len         (enq_len),
      .enq_src_port    (enq_src_port),
      .enq_pri         (enq_pri),
      .enq_tc          (enq_tc),
      .enq_port_mask   (enq_port_mask),
      .enq_ect         (enq_ect),
      .enq_discard     (enq_discard),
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
      .pending_ports   (parse_pending),
      .ramp_class_sel  (ramp_class_sel),
      .ramp_counts     (ramp_counts),
      .s2_ready        (s2_ready),
      .s1_valid        (s1_valid),
      .s1              (s1),
      .s1_ramps        (s1_ramps)
  );

  // S2 threshold checks and ECN draws
  typedef logic [PKT_CELLS_W:0] leave_t;

  leave_t                        ahead_q_leave;
  cells_t                        ahead_q_add_resv;
  cells_t                        ahead_q_add_shared;
  occ_t                          ahead_g_shared;
  occ_t                          ahead_g_headroom;
  leave_t                        ahead_g_leave;
  cells_t                        ahead_g_add_shared;
  cells_t                        ahead_g_add_headroom;
  occ_t                          hold_q_resv;
  occ_t                          hold_q_shared;
  leave_t                        hold_q_leave;
  occ_t                          hold_g_shared;
  occ_t                          hold_g_headroom;
  leave_t                        hold_g_leave;
  occ_t                          egress_use;
  occ_t                          ingress_use;
  pool_cells_t                   ahead_e_add;
  pool_cells_t                   ahead_e_leave;
  cells_t                        ahead_i_add;
  leave_t                        ahead_i_leave;
  pool_cells_t                   hold_e_leave;
  leave_t                        hold_i_leave;
  occ_t                          ahead_mc_shared        [NUM_PORTS];
  leave_t                        ahead_mc_leave         [NUM_PORTS];
  cells_t                        ahead_mc_add_shared    [NUM_PORTS];
  occ_t                          hold_mc_shared         [NUM_PORTS];
  leave_t                        hold_mc_leave          [NUM_PORTS];
  cells_t                        hold_mc_add_shared     [NUM_PORTS];
  alpha_t                        ahead_mc_alpha         [NUM_PORTS];
  alpha_t                        hold_mc_alpha          [NUM_PORTS];
  logic          [NUM_PORTS-1:0] ahead_queue_ok;
  logic          [NUM_PORTS-1:0] hold_queue_ok;
  logic          [NUM_PORTS-1:0] ahead_replica_fits;
  logic          [NUM_PORTS-1:0] hold_replica_fits;
  logic                          ahead_group_fits;
  logic                          hold_group_fits;

  checked_beat_t                 s2;
  checked_beat_t                 ahead_checked;
  checked_beat_t                 hold_checked;
  logic                          ahead_fits;
  cells_t                        ahead_resv;
  cells_t                        ahead_over;
  logic                          ahead_headroom;
  occ_t                          ahead_seen_g_shared;
  occ_t                          ahead_seen_g_headroom;
  occ_t                          ahead_seen_ingress_use;
  logic                          hold_fits;
  cells_t                        hold_resv;
  cells_t                        hold_over;
  logic                          hold_headroom;
  occ_t                          hold_seen_g_shared;
  occ_t                          hold_seen_g_headroom;
  occ_t                          hold_seen_ingress_use;

  ltm_adm_check u_ahead_check (
      .cells           (s1.cells),
      .q_min           (s1.setting.q_min),
      .q_alpha         (s1.setting.q_alpha),
      .g_alpha         (s1.setting.g_alpha),
      .g_headroom_size (s1.setting.g_headroom),
      .lossless        (s1.setting.lossless),
      .egress_pool     (s1.setting.egress_pool),
      .ingress_pool    (s1.setting.ingress_pool),
      .q_resv          (ahead_q_resv),
      .q_shared        (ahead_q_shared),
      .q_leave         (ahead_q_leave),
      .q_add_resv      (ahead_q_add_resv),
      .q_add_shared    (ahead_q_add_shared),
      .g_shared        (ahead_g_shared),
      .g_headroom      (ahead_g_headroom),
      .g_leave         (ahead_g_leave),
      .g_add_shared    (ahead_g_add_shared),
      .g_add_headroom  (ahead_g_add_headroom),
      .egress_use      (egress_use),
      .egress_add      (ahead_e_add),
      .egress_leave    (ahead_e_leave),
      .ingress_use     (ingress_use),
      .ingress_add     (ahead_i_add),
      .ingress_leave   (ahead_i_leave),
      .pair_cells      ('0),
      .pair_resv       (1'b0),
      .pair_egress     ('0),
      .pair_ingress    ('0),
      .fits            (ahead_fits),
      .resv            (ahead_resv),
      .over            (ahead_over),
      .headroom        (ahead_headroom),
      .group_fits      (ahead_group_fits),
      .seen_g_shared   (ahead_seen_g_shared),
      .seen_g_headroom (ahead_seen_g_headroom),
      .seen_ingress_use(ahead_seen_ingress_use)
  );

  ltm_adm_check u_hold_check (
      .cells           (s2.beat.cells),
      .q_min           (s2.beat.setting.q_min),
      .q_alpha         (s2.beat.setting.q_alpha),
      .g_alpha         (s2.beat.setting.g_alpha),
      .g_headroom_size (s2.beat.setting.g_headroom),
      .lossless        (s2.beat.setting.lossless),
      .egress_pool     (s2.beat.setting.egress_pool),
      .ingress_pool    (s2.beat.setting.ingress_pool),
      .q_resv          (hold_q_resv),
      .q_shared        (hold_q_shared),
      .q_leave         (hold_q_leave),
      .q_add_resv      ('0),
      .q_add_shared    ('0),
      .g_shared        (hold_g_shared),
      .g_headroom      (hold_g_headroom),
      .g_leave         (hold_g_leave),
      .g_add_shared    ('0),
      .g_add_headroom  ('0),
      .egress_use      (egress_use),
      .egress_add      ('0),
      .egress_leave    (hold_e_leave),
      .ingress_use     (ingress_use),
      .ingress_add     ('0),
      .ingress_leave   (hold_i_leave),
      .pair_cells      ('0),
      .pair_resv       (1'b0),
      .pair_egress     ('0),
      .pair_ingress    ('0),
      .fits            (hold_fits),
      .resv            (hold_resv),
      .over            (hold_over),
      .headroom        (hold_headroom),
      .group_fits      (hold_group_fits),
      .seen_g_shared   (hold_seen_g_shared),
      .seen_g_headroom (hold_seen_g_headroom),
      .seen_ingress_use(hold_seen_ingress_use)
  );

  // Replica queue checks
  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      ahead_mc_alpha[p]     = s1.mc_alpha[p];
      hold_mc_alpha[p]      = s2.beat.mc_alpha[p];
      hold_mc_add_shared[p] = '0;
    end
  end

  ltm_adm_mcast_check u_ahead_mcast_check (
      .cells        (s1.cells),
      .replica_cells(s1.replica_cells),
      .q_alpha     (ahead_mc_alpha),
      .egress_pool (s1.setting.egress_pool),
      .q_shared    (ahead_mc_shared),
      .q_leave     (ahead_mc_leave),
      .q_add_shared(ahead_mc_add_shared),
      .egress_use  (egress_use),
      .egress_add  (ahead_e_add),
      .pair_cells  ('0),
      .pair_egress ('0),
      .queue_ok    (ahead_queue_ok),
      .replica_fits(ahead_replica_fits)
  );

  ltm_adm_mcast_check u_hold_mcast_check (
      .cells        (s2.beat.cells),
      .replica_cells(s2.beat.replica_cells),
      .q_alpha     (hold_mc_alpha),
      .egress_pool (s2.beat.setting.egress_pool),
      .q_shared    (hold_mc_shared),
      .q_leave     (hold_mc_leave),
      .q_add_shared(hold_mc_add_shared),
      .egress_use  (egress_use),
      .egress_add  ('0),
      .pair_cells  ('0),
      .pair_egress ('0),
      .queue_ok    (hold_queue_ok),
      .replica_fits(hold_replica_fits)
  );

  // Free-running draws. S2 compares against the next values, which are those of the
  // decision cycle, since S2 is refreshed in every cycle that S3 does not take it.
  prob_t [NUM_PORTS-1:0] lfsr;
  prob_t [NUM_PORTS-1:0] next_draw;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      next_draw[p] = {1'b0, lfsr[p][PROB_W-1:1]} ^ (lfsr[p][0] ? LFSR_TAPS : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lfsr <= LFSR_SEEDS;
    end else begin
      lfsr <= next_draw;
    end
  end

  // Pause storms of the beat's class on every port, taken one cycle before the decision
  // so that no lookup sits in front of the decision logic
  logic [NUM_PORTS-1:0] ahead_storm;
  logic [NUM_PORTS-1:0] hold_storm;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      ahead_storm[p] = (wd.storm[p*NUM_CLASSES+:NUM_CLASSES] & s1.class_sel) != '0;
      hold_storm[p]  = (wd.storm[p*NUM_CLASSES+:NUM_CLASSES] & s2.beat.class_sel) != '0;
    end
  end

  // Marking probabilities of every port, multiplied out as the beat enters S2 and kept
  // while S2 holds it, and their draws
  chances_t             ahead_chances;
  logic [NUM_PORTS-1:0] ahead_hit;
  logic [NUM_PORTS-1:0] hold_hit;
  logic [NUM_PORTS-1:0] ahead_enable;
  logic [NUM_PORTS-1:0] ahead_drop;
  logic [NUM_PORTS-1:0] hold_enable;
  logic [NUM_PORTS-1:0] hold_drop;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      ahead_chances[p] = chance_of(s1_ramps[p], s1.setting.ecn[p].slope, s1.setting.ecn[p].pmax);
      ahead_hit[p] = chance_t'(next_draw[p]) < ahead_chances[p];
      hold_hit[p] = chance_t'(next_draw[p]) < s2.chances[p];
      ahead_enable[p] = s1.setting.ecn[p].enable;
      ahead_drop[p] = s1.setting.ecn[p].drop;
      hold_enable[p] = s2.beat.setting.ecn[p].enable;
      hold_drop[p] = s2.beat.setting.ecn[p].drop;
    end
  end

  always_comb begin
    ahead_checked = '{
        beat: s1,
        chances: ahead_chances,
        fits: ahead_fits,
        resv: ahead_resv,
        over: ahead_over,
        headroom: ahead_headroom,
        group_fits: ahead_group_fits,
        queue_ok: ahead_queue_ok,
        replica_fits: ahead_replica_fits,
        storm: ahead_storm,
        ecn_mark: s1.ect ? ahead_enable & ahead_hit : '0,
        ecn_drop: (s1.ect || s1.setting.lossless) ? '0 : ahead_drop & ahead_hit,
        seen_g_shared: ahead_seen_g_shared,
        seen_g_headroom: ahead_seen_g_headroom,
        seen_ingress_use: ahead_seen_ingress_use
    };
    hold_checked = '{
        beat: s2.beat,
        chances: s2.chances,
        fits: hold_fits,
        resv: hold_resv,
        over: hold_over,
        headroom: hold_headroom,
        group_fits: hold_group_fits,
        queue_ok: hold_queue_ok,
        replica_fits: hold_replica_fits,
        storm: hold_storm,
        ecn_mark: s2.beat.ect ? hold_enable & hold_hit : '0,
        ecn_drop: (s2.beat.ect || s2.beat.setting.lossless) ? '0 : hold_drop & hold_hit,
        seen_g_shared: hold_seen_g_shared,
        seen_g_headroom: hold_seen_g_headroom,
        seen_ingress_use: hold_seen_ingress_use
    };
  end

  // S2 register, refreshed while S3 holds it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else if (s2_ready) begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2 <= s2_ready ? ahead_checked : hold_checked;
  end

  // S3 decision and outputs
  logic                           charge_valid;
  logic           [NUM_PORTS-1:0] charge_ports;
  logic           [  CLASS_W-1:0] charge_class;
  group_t                         charge_group;
  cells_t                         charge_resv;
  cells_t                         charge_over;
  logic                           charge_headroom;
  pool_cells_t                    charge_egress;
  logic                           reverse_valid;
  logic           [NUM_PORTS-1:0] reverse_ports;
  logic           [  CLASS_W-1:0] reverse_class;
  logic           [NUM_CLASSES-1:0] reverse_class_sel;
  group_t                         reverse_group;
  cells_t                         reverse_cells;
  cells_t                         reverse_resv;
  cells_t                         reverse_over;
  logic           [NUM_PORTS-1:0] busy_ports;
  replica_count_t                 charge_ids;
  logic                           charge_id_headroom;
  replica_count_t                 reverse_ids;
  replica_count_t                 id_room;
  replica_count_t                 id_headroom_room;
  logic                           decide_ready;


  ltm_adm_decide u_decide (
      .clk                  (clk),
      .rst_n                (rst_n),
      .beat_valid           (s2_valid),
      .beat_cell            (s2.beat.ptr),
      .beat_sop             (s2.beat.sop),
      .beat_eop             (s2.beat.eop),
      .beat_class           (s2.beat.dest[CLASS_W-1:0]),
      .beat_src_port        (s2.beat.src_port),
      .beat_pri             (s2.beat.pri),
      .beat_len             (s2.beat.len),
      .beat_cells           (s2.beat.cells),
      .beat_drop_event      (s2.beat.drop_event),
      .beat_fits            (s2.fits),
      .beat_lossless        (s2.beat.setting.lossless),
      .beat_resv            (s2.resv),
      .beat_over            (s2.over),
      .beat_headroom        (s2.headroom),
      .beat_ecn_mark        (s2.ecn_mark),
      .beat_ecn_drop        (s2.ecn_drop),
      .beat_ports           (s2.beat.ports),
      .beat_down            (s2.beat.down),
      .beat_mcast           (s2.beat.mcast),
      .beat_queue_ok        (s2.queue_ok),
      .beat_replica_fits    (s2.replica_fits),
      .beat_replica_cells   (s2.beat.replica_cells),
      .beat_group_fits      (s2.group_fits),
      .beat_storm           (s2.storm),
      .beat_id_room         (id_room),
      .beat_id_headroom_room(id_headroom_room),
      .now                  (age.now),
      .replica_available    (replica.available),
      .ready_own            (decide_ready),
      .advance              (decide_ready),
      .commit               (commit),
      .charge_valid         (charge_valid),
      .charge_ports         (charge_ports),
      .charge_class         (charge_class),
      .charge_group         (charge_group),
      .charge_resv          (charge_resv),
      .charge_over          (charge_over),
      .charge_headroom      (charge_headroom),
      .charge_egress        (charge_egress),
      .charge_ids           (charge_ids),
      .charge_id_headroom   (charge_id_headroom),
      .reverse_valid        (reverse_valid),
      .reverse_ports        (reverse_ports),
      .reverse_class        (reverse_class),
      .reverse_class_sel    (reverse_class_sel),
      .reverse_group        (reverse_group),
      .reverse_cells        (reverse_cells),
      .reverse_resv         (reverse_resv),
      .reverse_over         (reverse_over),
      .reverse_ids          (reverse_ids),
      .link                 (link),
      .drop_rel             (drop_rel),
      .chain                (chain),
      .qevent               (qevent),
      .reserve_valid        (replica.reserve_valid),
      .reserve_count        (replica.reserve_count),
      .cancel_valid         (replica.cancel_valid),
      .cancel_count         (replica.cancel_count),
      .event_pulse          (cfg.adm_event),
      .busy_ports           (busy_ports)
  );

  // Occupancy counters
  ltm_adm_counters u_counters (
      .clk                 (clk),
      .rst_n               (rst_n),
      .commit              (commit),
      .charge_valid        (charge_valid),
      .charge_ports        (charge_ports),
      .charge_class        (charge_class),
      .charge_group        (charge_group),
      .charge_resv         (charge_resv),
      .charge_over         (charge_over),
      .charge_headroom     (charge_headroom),
      .charge_egress       (charge_egress),
      .reverse_valid       (reverse_valid),
      .reverse_ports       (reverse_ports),
      .reverse_class       (reverse_class),
      .reverse_class_sel   (reverse_class_sel),
      .reverse_group       (reverse_group),
      .reverse_cells       (reverse_cells),
      .reverse_resv        (reverse_resv),
      .reverse_over        (reverse_over),
      .queue               (queue),
      .discharge           (discharge),
      .ahead_queue         (s1.dest),
      .ahead_group         ({s1.src_port, s1.pri}),
      .ahead_queue_sel     (s1.dest_sel),
      .ahead_group_sel     (s1.group_sel),
      .ahead_q_resv        (ahead_q_resv),
      .ahead_q_shared      (ahead_q_shared),
      .ahead_q_leave       (ahead_q_leave),
      .ahead_q_add_resv    (ahead_q_add_resv),
      .ahead_q_add_shared  (ahead_q_add_shared),
      .ahead_g_shared      (ahead_g_shared),
      .ahead_g_headroom    (ahead_g_headroom),
      .ahead_g_leave       (ahead_g_leave),
      .ahead_g_add_shared  (ahead_g_add_shared),
      .ahead_g_add_headroom(ahead_g_add_headroom),
      .ahead_class_sel     (s1.class_sel),
      .ahead_mc_shared     (ahead_mc_shared),
      .ahead_mc_leave      (ahead_mc_leave),
      .ahead_mc_add_shared (ahead_mc_add_shared),
      .hold_queue          (s2.beat.dest),
      .hold_group          ({s2.beat.src_port, s2.beat.pri}),
      .hold_queue_sel      (s2.beat.dest_sel),
      .hold_group_sel      (s2.beat.group_sel),
      .hold_q_resv         (hold_q_resv),
      .hold_q_shared       (hold_q_shared),
      .hold_q_leave        (hold_q_leave),
      .hold_g_shared       (hold_g_shared),
      .hold_g_headroom     (hold_g_headroom),
      .hold_g_leave        (hold_g_leave),
      .hold_class_sel      (s2.beat.class_sel),
      .hold_mc_shared      (hold_mc_shared),
      .hold_mc_leave       (hold_mc_leave),
      .ramp_class_sel      (ramp_class_sel),
      .ramp_counts         (ramp_counts),
      .egress_use          (egress_use),
      .ingress_use         (ingress_use),
      .ahead_e_add         (ahead_e_add),
      .ahead_e_leave       (ahead_e_leave),
      .ahead_i_add         (ahead_i_add),
      .ahead_i_leave       (ahead_i_leave),
      .hold_e_leave        (hold_e_leave),
      .hold_i_leave        (hold_i_leave),
      .scan_group          (pfc.scan_group),
      .scan_shared         (pfc.scan_shared),
      .scan_headroom       (pfc.scan_headroom),
      .stat_queue          (cfg.stat_queue),
      .stat_group          (cfg.stat_group),
      .stat_q_mark_clear   (cfg.stat_q_mark_clear),
      .stat_g_mark_clear   (cfg.stat_g_mark_clear),
      .stat_q_resv         (cfg.stat_q_resv),
      .stat_q_shared       (cfg.stat_q_shared),
      .stat_g_resv         (cfg.stat_g_resv),
      .stat_g_shared       (cfg.stat_g_shared),
      .stat_g_headroom     (cfg.stat_g_headroom),
      .stat_q_watermark    (cfg.stat_q_watermark),
      .stat_g_watermark    (cfg.stat_g_watermark)
  );

  assign thresh.egress_used = egress_use;
  assign thresh.ingress_used = ingress_use;

  // Replica ids per group
  ltm_adm_ids u_ids (
      .clk                (clk),
      .rst_n              (rst_n),
      .commit             (commit),
      .charge_valid       (charge_valid),
      .charge_group       (charge_group),
      .charge_ids         (charge_ids),
      .charge_id_headroom (charge_id_headroom),
      .reverse_valid      (reverse_valid),
      .reverse_group      (reverse_group),
      .reverse_ids        (reverse_ids),
      .queue              (queue),
      .load_ahead         (s2_ready),
      .ahead_group        ({s1.src_port, s1.pri}),
      .ahead_group_sel    (s1.group_sel),
      .ahead_limit        (s1.setting.id_limit),
      .ahead_headroom_size(s1.setting.id_headroom),
      .ahead_pool         (s1.setting.id_pool),
      .hold_group_sel     (s2.beat.group_sel),
      .hold_limit         (s2.beat.setting.id_limit),
      .hold_headroom_size (s2.beat.setting.id_headroom),
      .hold_pool          (s2.beat.setting.id_pool),
      .room               (id_room),
      .headroom_room      (id_headroom_room),
      .arr_ids            (pfc.arr_ids),
      .arr_id_room        (pfc.arr_id_room),
      .arr_id_headroom    (pfc.arr_id_headroom),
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

  // PFC arrival, counts after the charge without this cycle's departures
  occ_t arrival_shared_add;
  occ_t arrival_headroom_add;

  assign arrival_shared_add = s2.headroom ? '0 : occ_t'(s2.over);
  assign arrival_headroom_add = s2.headroom ? occ_t'(s2.over) : '0;

  assign pfc.arr_valid = commit && charge_valid;
  assign pfc.arr_group = charge_group;
  assign pfc.arr_shared = s2.seen_g_shared + arrival_shared_add;
  assign pfc.arr_headroom = s2.seen_g_headroom + arrival_headroom_add;
  assign pfc.arr_limit = dynamic_limit(
      s2.beat.setting.g_alpha,
      s2.beat.setting.ingress_pool,
      s2.seen_ingress_use + arrival_shared_add
  );

  // PFC scan, on the live set
  assign pfc.scan_limit = dynamic_limit(
      thresh.g_alpha[pfc.scan_group], thresh.ingress_pool, ingress_use
  );

  // Idle report, from first beats that can still be admitted and admitted packets in S3
  logic [NUM_PORTS-1:0] pending;

  assign pending = parse_pending | admissible_ports(
      s2_valid, s2.beat.sop, s2.beat.drop_event, s2.beat.ports
  ) | busy_ports;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port.adm_idle <= '1;
    end else begin
      port.adm_idle <= ~pending;
    end
  end

endmodule
