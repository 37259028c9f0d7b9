// Admission and accounting, a three-stage pipeline with one beat per cycle.
// S1 parses a beat, finds its queue, group, the ports it goes to and the drop causes of the
// first beat, takes the packet's settings from the live set and starts its ECN ramp from the
// queue's cell count. S2 makes the threshold checks, including one queue check per port for
// a multicast packet, on counts that already include this cycle's updates and multiplies
// out the ramp. S3 decides, charges and drives the outputs. While S3 stalls, S2 rereads the
// counts every cycle.
module ltm_admission
  import ltm_pkg::*;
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

  typedef logic [PKT_CELLS_W-1:0] cells_t;
  typedef logic [OCC_W+PROB_W-1:0] product_t;
  typedef logic [$clog2(NUM_PORTS + 1)-1:0] replica_count_t;

  localparam prob_t LFSR_TAPS = 16'hB400;
  localparam prob_t LFSR_SEED = 16'h0001;

  typedef struct packed {
    cell_t                ptr;
    logic                 sop;
    logic                 eop;
    logic [LEN_W-1:0]     len;
    port_t                src_port;
    logic [PRI_W-1:0]     pri;
    logic [CLASS_W-1:0]   tc;
    logic [NUM_PORTS-1:0] port_mask;
    logic                 ect;
    logic                 discard;
  } raw_beat_t;

  // Settings of one packet, read once from the live set
  typedef struct packed {
    occ_t   q_min;
    alpha_t q_alpha;
    alpha_t g_alpha;
    occ_t   g_headroom;
    logic   lossless;
    occ_t   egress_pool;
    occ_t   ingress_pool;
    occ_t   ecn_kmin;
    occ_t   ecn_kmax;
    prob_t  ecn_pmax;
    prob_t  ecn_slope;
    logic   ecn_enable;
    logic   ecn_drop;
    ids_t   id_limit;
    ids_t   id_headroom;
    ids_t   id_pool;
  } setting_t;

  // ECN ramp position of the queue's cell count
  typedef struct packed {
    logic below;
    logic above;
    occ_t excess;
  } ramp_t;

  typedef struct packed {
    cell_t                  ptr;
    logic                   sop;
    logic                   eop;
    queue_t                 dest;
    logic [NUM_PORTS-1:0]   ports;
    logic [NUM_PORTS-1:0]   down;
    logic                   mcast;
    logic [NUM_CLASSES-1:0] class_sel;
    alpha_t [NUM_PORTS-1:0] mc_alpha;
    port_t                  src_port;
    logic [PRI_W-1:0]       pri;
    logic [LEN_W-1:0]       len;
    cells_t                 cells;
    logic [NUM_QUEUES-1:0]  dest_sel;
    logic [NUM_GROUPS-1:0]  group_sel;
    logic                   ect;
    logic [ADM_EV_W-1:0]    drop_event;
    setting_t               setting;
  } parsed_beat_t;

  typedef struct packed {
    parsed_beat_t         beat;
    ramp_t                ramp;
    logic                 fits;
    cells_t               resv;
    cells_t               over;
    logic                 headroom;
    logic                 group_fits;
    logic [NUM_PORTS-1:0] queue_ok;
    logic                 ecn_mark;
    logic                 ecn_drop;
    occ_t                 seen_g_shared;
    occ_t                 seen_g_headroom;
    occ_t                 seen_ingress_use;
  } checked_beat_t;

  function automatic ramp_t ramp_of(input occ_t count, input occ_t kmin, input occ_t kmax);
    ramp_of.below  = count < kmin;
    ramp_of.above  = count >= kmax;
    ramp_of.excess = count - kmin;
  endfunction

  // Draw below min((o - kmin) x slope, pmax), or always at and above kmax
  function automatic logic ramp_hit(input ramp_t ramp, input prob_t slope, input prob_t pmax,
                                    input prob_t value);
    product_t product;
    product = product_t'(ramp.excess) * product_t'(slope);
    if (ramp.below) return 1'b0;
    if (ramp.above) return 1'b1;
    return value < pmax && ((product >> PROB_W) != '0 || value < prob_t'(product));
  endfunction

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

  // Input skid, closed until the cell pool has finished its sweep
  logic      accept_en;
  logic      in_ready;
  logic      raw_valid;
  logic      raw_ready;
  raw_beat_t raw;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_en <= 1'b0;
    end else begin
      accept_en <= cfg.init_done;
    end
  end

  assign enq_ready = rst_n && accept_en && in_ready;

  // First-beat fields are don't-care on later beats, so they are zeroed there
  raw_beat_t enq_beat;

  always_comb begin
    enq_beat     = '0;
    enq_beat.ptr = enq_cell;
    enq_beat.sop = enq_sop;
    enq_beat.eop = enq_eop;
    if (enq_sop) begin
      enq_beat.len       = enq_len;
      enq_beat.src_port  = enq_src_port;
      enq_beat.pri       = enq_pri;
      enq_beat.tc        = enq_tc;
      enq_beat.port_mask = enq_port_mask;
      enq_beat.ect       = enq_ect;
      enq_beat.discard   = enq_discard;
    end
  end

  ltm_skid #(
      .WIDTH($bits(raw_beat_t))
  ) u_in_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (enq_valid && accept_en),
      .in_ready (in_ready),
      .in_data  (enq_beat),
      .out_valid(raw_valid),
      .out_ready(raw_ready),
      .out_data (raw)
  );

  // S1 parse. Ports that are down leave a multicast mask here, and a packet with one
  // port left goes on as unicast.
  parsed_beat_t                 parsed;
  logic         [NUM_PORTS-1:0] up_ports;
  logic         [NUM_PORTS-1:0] addressed;
  logic                         fanout;
  port_t                        mask_port;
  group_t                       parsed_group;
  occ_t                         parsed_count;
  ramp_t                        parsed_ramp;

  assign up_ports  = raw.port_mask & port.up;
  assign addressed = (up_ports != '0) ? up_ports : raw.port_mask;
  assign fanout    = (up_ports & (up_ports - 1'b1)) != '0;

  always_comb begin
    mask_port = '0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      if (addressed[p]) mask_port = port_t'(p);
    end
  end

  assign parsed_group = {raw.src_port, raw.pri};

  always_comb begin
    parsed                         = '0;
    parsed.ptr                     = raw.ptr;
    parsed.sop                     = raw.sop;
    parsed.eop                     = raw.eop;
    parsed.dest                    = {mask_port, raw.tc};
    parsed.ports                   = addressed;
    parsed.down                    = raw.port_mask & ~port.up;
    parsed.mcast                   = fanout;
    parsed.class_sel[raw.tc]       = 1'b1;
    parsed.src_port                = raw.src_port;
    parsed.pri                     = raw.pri;
    parsed.len                     = raw.len;
    parsed.cells                   = cells_of_len(raw.len);
    parsed.ect                     = raw.ect;
    parsed.dest_sel[parsed.dest]   = 1'b1;
    parsed.group_sel[parsed_group] = 1'b1;
    if (raw.sop) begin
      if (raw.len == '0 || raw.len > LEN_W'(MAX_PKT_BYTES)) begin
        parsed.drop_event[EV_BAD_LEN] = 1'b1;
      end else if (raw.port_mask == '0) begin
        parsed.drop_event[EV_EMPTY_MASK] = 1'b1;
      end else if (up_ports == '0) begin
        parsed.drop_event[EV_PORT_DOWN] = 1'b1;
      end else if (raw.discard) begin
        parsed.drop_event[EV_DISCARD] = 1'b1;
      end
    end

    // Settings from the live set, read as the beat enters S1
    parsed.setting.q_min        = thresh.q_min[parsed.dest];
    parsed.setting.q_alpha      = thresh.q_alpha[parsed.dest];
    parsed.setting.g_alpha      = thresh.g_alpha[parsed_group];
    parsed.setting.g_headroom   = thresh.g_headroom[parsed_group];
    parsed.setting.lossless     = thresh.lossless[raw.src_port][raw.pri];
    parsed.setting.egress_pool  = thresh.egress_pool;
    parsed.setting.ingress_pool = thresh.ingress_pool;
    parsed.setting.ecn_kmin     = thresh.ecn_kmin[parsed.dest];
    parsed.setting.ecn_kmax     = thresh.ecn_kmax[parsed.dest];
    parsed.setting.ecn_pmax     = thresh.ecn_pmax[parsed.dest];
    parsed.setting.ecn_slope    = thresh.ecn_slope[parsed.dest];
    parsed.setting.ecn_enable   = thresh.ecn_enable[parsed.dest];
    parsed.setting.ecn_drop     = thresh.ecn_drop[parsed.dest];
    parsed.setting.id_limit     = thresh.g_mc_id_limit[parsed_group];
    parsed.setting.id_headroom  = thresh.g_mc_id_headroom[parsed_group];
    parsed.setting.id_pool      = thresh.mc_id_pool;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      parsed.mc_alpha[p] = thresh.q_alpha[{port_t'(p), raw.tc}];
    end

    // Multicast takes no queue minimum and no ECN ramp
    if (fanout) begin
      parsed.setting.q_min      = '0;
      parsed.setting.ecn_enable = 1'b0;
      parsed.setting.ecn_drop   = 1'b0;
    end
  end

  assign parsed_ramp = ramp_of(parsed_count, parsed.setting.ecn_kmin, parsed.setting.ecn_kmax);

  // S1 register
  logic         s1_valid;
  logic         s1_ready;
  parsed_beat_t s1;
  ramp_t        s1_ramp;
  logic         s2_valid;
  logic         s2_ready;
  logic         commit;

  assign s2_ready  = !s2_valid || commit;
  assign s1_ready  = !s1_valid || s2_ready;
  assign raw_ready = s1_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else if (s1_ready) begin
      s1_valid <= raw_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_ready) begin
      s1 <= parsed;
    end
  end

  // The ramp of a held beat follows its queue, so its count lags by two cycles at most
  occ_t ahead_q_resv;
  occ_t ahead_q_shared;
  occ_t hold_q_resv;
  occ_t hold_q_shared;

  always_ff @(posedge clk) begin
    s1_ramp <= s1_ready ? parsed_ramp :
        ramp_of(ahead_q_resv + ahead_q_shared, s1.setting.ecn_kmin, s1.setting.ecn_kmax);
  end

  // S2 threshold checks and ECN draws
  typedef logic [PKT_CELLS_W:0] leave_t;
  typedef logic [PKT_CELLS_W+3:0] pool_cells_t;

  leave_t                        ahead_q_leave;
  cells_t                        ahead_q_add_resv;
  cells_t                        ahead_q_add_shared;
  occ_t                          ahead_g_shared;
  occ_t                          ahead_g_headroom;
  leave_t                        ahead_g_leave;
  cells_t                        ahead_g_add_shared;
  cells_t                        ahead_g_add_headroom;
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
      .cells       (s1.cells),
      .q_alpha     (ahead_mc_alpha),
      .egress_pool (s1.setting.egress_pool),
      .q_shared    (ahead_mc_shared),
      .q_leave     (ahead_mc_leave),
      .q_add_shared(ahead_mc_add_shared),
      .egress_use  (egress_use),
      .egress_add  (ahead_e_add),
      .egress_leave(ahead_e_leave),
      .queue_ok    (ahead_queue_ok)
  );

  ltm_adm_mcast_check u_hold_mcast_check (
      .cells       (s2.beat.cells),
      .q_alpha     (hold_mc_alpha),
      .egress_pool (s2.beat.setting.egress_pool),
      .q_shared    (hold_mc_shared),
      .q_leave     (hold_mc_leave),
      .q_add_shared(hold_mc_add_shared),
      .egress_use  (egress_use),
      .egress_add  ('0),
      .egress_leave(hold_e_leave),
      .queue_ok    (hold_queue_ok)
  );

  // Free-running draw. S2 compares against the next value, which is the one of the
  // decision cycle, since S2 is refreshed in every cycle that S3 does not take it.
  prob_t lfsr;
  prob_t next_draw;

  assign next_draw = {1'b0, lfsr[PROB_W-1:1]} ^ (lfsr[0] ? LFSR_TAPS : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lfsr <= LFSR_SEED;
    end else begin
      lfsr <= next_draw;
    end
  end

  logic ahead_hit;
  logic hold_hit;

  assign ahead_hit = ramp_hit(s1_ramp, s1.setting.ecn_slope, s1.setting.ecn_pmax, next_draw);
  assign hold_hit = ramp_hit(
      s2.ramp, s2.beat.setting.ecn_slope, s2.beat.setting.ecn_pmax, next_draw
  );

  always_comb begin
    ahead_checked = '{
        beat: s1,
        ramp: s1_ramp,
        fits: ahead_fits,
        resv: ahead_resv,
        over: ahead_over,
        headroom: ahead_headroom,
        group_fits: ahead_group_fits,
        queue_ok: ahead_queue_ok,
        ecn_mark: s1.ect && s1.setting.ecn_enable && ahead_hit,
        ecn_drop: !s1.ect && !s1.setting.lossless && s1.setting.ecn_drop && ahead_hit,
        seen_g_shared: ahead_seen_g_shared,
        seen_g_headroom: ahead_seen_g_headroom,
        seen_ingress_use: ahead_seen_ingress_use
    };
    hold_checked = '{
        beat: s2.beat,
        ramp:
        ramp_of
        (
          hold_q_resv + hold_q_shared, s2.beat.setting.ecn_kmin, s2.beat.setting.ecn_kmax
        ),
        fits: hold_fits,
        resv: hold_resv,
        over: hold_over,
        headroom: hold_headroom,
        group_fits: hold_group_fits,
        queue_ok: hold_queue_ok,
        ecn_mark: s2.beat.ect && s2.beat.setting.ecn_enable && hold_hit,
        ecn_drop:
        !
        s2.beat.ect
        && !
        s2.beat.setting.lossless
        &&
        s2.beat.setting.ecn_drop
        &&
        hold_hit,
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

  // S3 decision and outputs, storm state taken in the decision cycle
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
  group_t                         reverse_group;
  cells_t                         reverse_cells;
  cells_t                         reverse_resv;
  cells_t                         reverse_over;
  logic           [NUM_PORTS-1:0] busy_ports;
  logic           [NUM_PORTS-1:0] storm_ports;
  replica_count_t                 charge_ids;
  logic                           charge_id_headroom;
  replica_count_t                 reverse_ids;
  replica_count_t                 id_room;
  replica_count_t                 id_headroom_room;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      storm_ports[p] = wd.storm[{port_t'(p), s2.beat.dest[CLASS_W-1:0]}];
    end
  end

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
      .beat_group_fits      (s2.group_fits),
      .beat_storm           (storm_ports),
      .beat_id_room         (id_room),
      .beat_id_headroom_room(id_headroom_room),
      .now                  (age.now),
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
      .reverse_group        (reverse_group),
      .reverse_cells        (reverse_cells),
      .reverse_resv         (reverse_resv),
      .reverse_over         (reverse_over),
      .reverse_ids          (reverse_ids),
      .link                 (link),
      .drop_rel             (drop_rel),
      .chain                (chain),
      .replica              (replica),
      .qevent               (qevent),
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
      .egress_use          (egress_use),
      .ingress_use         (ingress_use),
      .ahead_e_add         (ahead_e_add),
      .ahead_e_leave       (ahead_e_leave),
      .ahead_i_add         (ahead_i_add),
      .ahead_i_leave       (ahead_i_leave),
      .hold_e_leave        (hold_e_leave),
      .hold_i_leave        (hold_i_leave),
      .ramp_queue          (parsed.dest),
      .ramp_count          (parsed_count),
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

  assign thresh.egress_used  = egress_use;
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

  function automatic logic [NUM_PORTS-1:0] admissible_ports(input logic valid, input logic sop,
                                                            input logic [ADM_EV_W-1:0] drop_event,
                                                            input logic [NUM_PORTS-1:0] ports);
    return (valid && sop && drop_event == '0) ? ports : '0;
  endfunction

  assign pending = admissible_ports(
      raw_valid, parsed.sop, parsed.drop_event, parsed.ports
  ) | admissible_ports(
      s1_valid, s1.sop, s1.drop_event, s1.ports
  ) | admissible_ports(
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
