// Deciding stage of the two-lane build: the S2 threshold checks and the S3 decisions of both
// lanes, which take their first beats in acceptance order, lane 0 first. Lane 1 sees lane 0's
// packet of the same cycle at its largest charge on every count that the lanes share, and
// we check it twice, once with that packet admitted into its own queue and once without, so
// that lane 0's decision only selects lane 1's reserved split in S3. Both lanes hold while
// either one stalls.
module ltm_adm_pair
  import ltm_pkg::*;
  import ltm_adm_pkg::*;
#(
    parameter int unsigned COUNT_W     = $clog2(NUM_PORTS + 1),
    parameter int unsigned AVAILABLE_W = COUNT_W
) (
    input logic clk,
    input logic rst_n,

    // S1 of every lane
    input logic         [LANES-1:0] s1_valid,
    input parsed_beat_t [LANES-1:0] s1,
    input ramps_t       [LANES-1:0] s1_ramps,
    input logic                     s2_ready,

    // Counts of each lane's beat as the counters hold them, with this cycle's departures and
    // reversals, for the beat entering S2 (ahead) and the beat kept there (hold)
    input occ_t        [LANES-1:0]                ahead_q_resv,
    input occ_t        [LANES-1:0]                ahead_q_shared,
    input leave_t      [LANES-1:0]                ahead_q_leave,
    input occ_t        [LANES-1:0]                ahead_g_shared,
    input occ_t        [LANES-1:0]                ahead_g_headroom,
    input leave_t      [LANES-1:0]                ahead_g_leave,
    input occ_t        [LANES-1:0][NUM_PORTS-1:0] ahead_mc_shared,
    input leave_t      [LANES-1:0][NUM_PORTS-1:0] ahead_mc_leave,
    input occ_t        [LANES-1:0]                hold_q_resv,
    input occ_t        [LANES-1:0]                hold_q_shared,
    input leave_t      [LANES-1:0]                hold_q_leave,
    input occ_t        [LANES-1:0]                hold_g_shared,
    input occ_t        [LANES-1:0]                hold_g_headroom,
    input leave_t      [LANES-1:0]                hold_g_leave,
    input occ_t        [LANES-1:0][NUM_PORTS-1:0] hold_mc_shared,
    input leave_t      [LANES-1:0][NUM_PORTS-1:0] hold_mc_leave,
    input occ_t                                   egress_use,
    input occ_t                                   ingress_use,
    input pool_cells_t                            ahead_e_leave,
    input leave_t                                 ahead_i_leave,
    input pool_cells_t                            hold_e_leave,
    input leave_t                                 hold_i_leave,

    // Pause storms, replica id rooms of each lane's decided beat, free ids and the time
    input logic [ NUM_QUEUES-1:0]              storm,
    input logic [      LANES-1:0][COUNT_W-1:0] id_room,
    input logic [      LANES-1:0][COUNT_W-1:0] id_headroom_room,
    input logic [AVAILABLE_W-1:0]              replica_available,
    input logic [       TS_W-1:0]              now,

    output logic commit,

    // S2 registers and the outcome that each lane's decision takes
    output logic          [    LANES-1:0] s2_valid,
    output checked_beat_t [    LANES-1:0] s2,
    output outcome_t      [    LANES-1:0] decided,
    output logic          [    LANES-1:0] decided_case,
    output prob_t         [NUM_PORTS-1:0] lfsr,

    // Largest id count of the lane before, for the beats entering S2 and held there
    output logic [LANES-1:0][COUNT_W-1:0] ahead_pair_ids,
    output logic [LANES-1:0][COUNT_W-1:0] hold_pair_ids,

    // Charges and reversals of every lane, on commit
    output logic        [LANES-1:0]                  charge_valid,
    output logic        [LANES-1:0][  NUM_PORTS-1:0] charge_ports,
    output logic        [LANES-1:0][    CLASS_W-1:0] charge_class,
    output group_t      [LANES-1:0]                  charge_group,
    output cells_t      [LANES-1:0]                  charge_resv,
    output cells_t      [LANES-1:0]                  charge_over,
    output logic        [LANES-1:0]                  charge_headroom,
    output pool_cells_t [LANES-1:0]                  charge_egress,
    output logic        [LANES-1:0][    COUNT_W-1:0] charge_ids,
    output logic        [LANES-1:0]                  charge_id_headroom,
    output logic        [LANES-1:0]                  reverse_valid,
    output logic        [LANES-1:0][  NUM_PORTS-1:0] reverse_ports,
    output logic        [LANES-1:0][    CLASS_W-1:0] reverse_class,
    output logic        [LANES-1:0][NUM_CLASSES-1:0] reverse_class_sel,
    output group_t      [LANES-1:0]                  reverse_group,
    output cells_t      [LANES-1:0]                  reverse_cells,
    output cells_t      [LANES-1:0]                  reverse_resv,
    output cells_t      [LANES-1:0]                  reverse_over,
    output logic        [LANES-1:0][    COUNT_W-1:0] reverse_ids,

    ltm_link_if.src    link    [LANES],
    ltm_release_if.src drop_rel[LANES],
    ltm_chain_if.src   chain   [LANES],
    ltm_qevent_if.adm  qevent  [LANES],

    output logic [LANES-1:0]                reserve_valid,
    output logic [LANES-1:0][  COUNT_W-1:0] reserve_count,
    output logic [LANES-1:0]                cancel_valid,
    output logic [LANES-1:0][  COUNT_W-1:0] cancel_count,
    output logic [LANES-1:0][ ADM_EV_W-1:0] event_pulse,
    output logic [LANES-1:0][NUM_PORTS-1:0] busy_ports,
    output logic [LANES-1:0][   HALVES-1:0] chain_halves,
    output logic [LANES-1:0]                failure_held
);

  // Draw lanes, one per port, each 8,192 steps of the same sequence ahead of the one before
  localparam prob_t LFSR_TAPS = 16'hB400;
  localparam prob_t [NUM_PORTS-1:0] LFSR_SEEDS = {
    16'h5FA2, 16'h2D25, 16'h312F, 16'h0362, 16'h1AA2, 16'h718C, 16'hE27B, 16'h0001
  };

  function automatic logic names_queue(input logic [NUM_PORTS-1:0] ports,
                                       input logic [CLASS_W-1:0] class_of, input queue_t target);
    return ports[port_of_queue(target)] && class_of == target[CLASS_W-1:0];
  endfunction

  function automatic logic [COUNT_W-1:0] ones(input logic [NUM_PORTS-1:0] ports);
    ones = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      ones = ones + COUNT_W'(ports[p]);
    end
  endfunction

  // Largest charges of an undecided first beat that passed its stream checks
  function automatic pool_cells_t largest_egress(
      input logic first, input logic mcast, input logic [NUM_PORTS-1:0] ports, input cells_t cells,
      input pool_cells_t [NUM_PORTS-1:0] replica_cells);
    logic [COUNT_W-1:0] count;
    count = ones(ports);
    if (!first || count == '0) return '0;
    return mcast ? replica_cells[PORT_W'(count-1'b1)] : pool_cells_t'(cells);
  endfunction

  function automatic logic [COUNT_W-1:0] largest_ids(input logic first, input logic mcast,
                                                     input logic [NUM_PORTS-1:0] ports);
    return (first && mcast) ? ones(ports) : '0;
  endfunction

  function automatic cells_t pair_queue_cells(input logic first, input logic [NUM_PORTS-1:0] ports,
                                              input logic [CLASS_W-1:0] class_of,
                                              input cells_t cells, input queue_t target);
    return (first && names_queue(ports, class_of, target)) ? cells : '0;
  endfunction

  // Forwarded charges of the decisions in S3, one term per lane
  logic commit_on;
  logic [LANES-1:0] decide_ready;
  logic [LANES-1:0] lane_commit;

  assign commit_on = &(decide_ready | ~s2_valid);
  assign commit = |lane_commit;

  pool_cells_t [LANES-1:0] fwd_egress;
  cells_t      [LANES-1:0] fwd_ingress;

  always_comb begin
    for (int unsigned k = 0; k < LANES; k++) begin
      fwd_egress[k]  = charge_valid[k] ? charge_egress[k] : '0;
      fwd_ingress[k] = (charge_valid[k] && !charge_headroom[k]) ? charge_over[k] : '0;
    end
  end

  // ECN draws. Each LFSR steps once per lane and cycle, and lane l compares with step l + 1,
  // so the two beats of one cycle draw apart.
  prob_t [LANES-1:0][NUM_PORTS-1:0] draw;

  function automatic prob_t step(input prob_t value);
    return {1'b0, value[PROB_W-1:1]} ^ (value[0] ? LFSR_TAPS : '0);
  endfunction

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      prob_t value;
      value = lfsr[p];
      for (int unsigned l = 0; l < LANES; l++) begin
        value = step(value);
        draw[l][p] = value;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lfsr <= LFSR_SEEDS;
    end else begin
      lfsr <= draw[LANES-1];
    end
  end

  // Checks of every lane. In the two-lane build the egress pool-free check leaves out the
  // cycle's departures, like the dynamic limits. Its exact sum over two pops and two
  // reversals would not fit in front of the compares.
  checked_beat_t [LANES-1:0] ahead_checked;
  checked_beat_t [LANES-1:0] hold_checked;
  pool_cells_t               pool_leave_ahead;
  pool_cells_t               pool_leave_hold;

  assign pool_leave_ahead = (LANES > 1) ? '0 : ahead_e_leave;
  assign pool_leave_hold  = (LANES > 1) ? '0 : hold_e_leave;

  // A unicast first beat that its decision stage will admit unless its ECN draw drops it, from
  // the fields it enters S3 with
  function automatic logic admits(
      input logic valid, input logic sop, input logic [ADM_EV_W-1:0] drop_event,
      input logic [NUM_PORTS-1:0] ports, input logic [NUM_PORTS-1:0] stormed, input logic fits,
      input logic eop, input cells_t cells);
    return valid && sop && drop_event == '0 && (ports & ~stormed) != '0 && fits &&
        eop == (cells == cells_t'(1));
  endfunction

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    // Forwarded terms of each S3 charge for this lane's ahead beat
    cells_t [LANES-1:0] q_add_resv;
    cells_t [LANES-1:0] q_add_shared;
    cells_t [LANES-1:0] g_add_shared;
    cells_t [LANES-1:0] g_add_headroom;
    cells_t [LANES-1:0] mc_add[NUM_PORTS];

    always_comb begin
      for (int unsigned k = 0; k < LANES; k++) begin
        logic hit_q;
        logic hit_g;
        hit_q = charge_valid[k] && names_queue(charge_ports[k], charge_class[k], s1[l].dest);
        hit_g = charge_valid[k] && charge_group[k] == group_t'({s1[l].src_port, s1[l].pri});
        q_add_resv[k] = hit_q ? charge_resv[k] : '0;
        q_add_shared[k] = hit_q ? charge_over[k] : '0;
        g_add_shared[k] = (hit_g && !charge_headroom[k]) ? charge_over[k] : '0;
        g_add_headroom[k] = (hit_g && charge_headroom[k]) ? charge_over[k] : '0;
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          mc_add[p][k] = (charge_valid[k] && charge_ports[k][p] &&
                          s1[l].class_sel[charge_class[k]]) ? charge_over[k] : '0;
        end
      end
    end

    // Largest charge of the lane before, in S1 for the ahead checks and in S2 for the hold
    // checks. Lane 0 has none.
    cells_t ahead_pair_cells;
    cells_t hold_pair_cells;
    pool_cells_t ahead_pair_egress;
    pool_cells_t hold_pair_egress;
    cells_t ahead_pair_ingress;
    cells_t hold_pair_ingress;
    logic [NUM_PORTS-1:0][PKT_CELLS_W-1:0] ahead_pair_mc;
    logic [NUM_PORTS-1:0][PKT_CELLS_W-1:0] hold_pair_mc;
    logic ahead_same;
    logic ahead_before_admitted;
    logic hold_before_admitted;

    if (l == 0) begin : g_first
      assign ahead_pair_cells = '0;
      assign hold_pair_cells = '0;
      assign ahead_pair_egress = '0;
      assign hold_pair_egress = '0;
      assign ahead_pair_ingress = '0;
      assign hold_pair_ingress = '0;
      assign ahead_pair_mc = '0;
      assign hold_pair_mc = '0;
      assign ahead_same = 1'b0;
      assign ahead_before_admitted = 1'b0;
      assign hold_before_admitted = 1'b0;
      assign ahead_pair_ids[l] = '0;
      assign hold_pair_ids[l] = '0;
    end else begin : g_after
      // The lane before in S1 and in S2, its first beats only while its stage holds one
      logic                   ahead_first;
      logic                   hold_first;
      logic                   ahead_mcast;
      logic                   hold_mcast;
      logic   [NUM_PORTS-1:0] ahead_ports;
      logic   [NUM_PORTS-1:0] hold_ports;
      queue_t                 ahead_dest;
      logic   [  CLASS_W-1:0] hold_class;
      cells_t                 ahead_cells;
      cells_t                 hold_cells;

      assign ahead_first = s1_valid[l-1] && s1[l-1].sop && s1[l-1].drop_event == '0;
      assign hold_first  = s2_valid[l-1] && s2[l-1].beat.sop && s2[l-1].beat.drop_event == '0;
      assign ahead_mcast = s1[l-1].mcast;
      assign hold_mcast  = s2[l-1].beat.mcast;
      assign ahead_ports = s1[l-1].ports;
      assign hold_ports  = s2[l-1].beat.ports;
      assign ahead_dest  = s1[l-1].dest;
      assign hold_class  = s2[l-1].beat.dest[CLASS_W-1:0];
      assign ahead_cells = s1[l-1].cells;
      assign hold_cells  = s2[l-1].beat.cells;

      always_comb begin
        ahead_pair_cells = pair_queue_cells(ahead_first, ahead_ports, ahead_dest[CLASS_W-1:0],
                                            ahead_cells, s1[l].dest);
        hold_pair_cells =
            pair_queue_cells(hold_first, hold_ports, hold_class, hold_cells, s2[l].beat.dest);
        ahead_pair_egress = largest_egress(ahead_first, ahead_mcast, ahead_ports, ahead_cells,
                                           s1[l-1].replica_cells);
        hold_pair_egress = largest_egress(hold_first, hold_mcast, hold_ports, hold_cells,
                                          s2[l-1].beat.replica_cells);
        ahead_pair_ingress = ahead_first ? ahead_cells : '0;
        hold_pair_ingress = hold_first ? hold_cells : '0;
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          ahead_pair_mc[p] = pair_queue_cells(
            ahead_first,
            ahead_ports,
            ahead_dest[CLASS_W-1:0],
            ahead_cells,
            {
              port_t'(p), s1[l].dest[CLASS_W-1:0]
            }
          );
          hold_pair_mc[p] = pair_queue_cells(
            hold_first,
            hold_ports,
            hold_class,
            hold_cells,
            {
              port_t'(p), s2[l].beat.dest[CLASS_W-1:0]
            }
          );
        end
        ahead_same = ahead_first && !ahead_mcast && ahead_dest == s1[l].dest;
      end

      // Lane 0's unicast admission into this queue, worked out as the beats enter S2 so that
      // S3 selects this lane's split from a register
      assign ahead_before_admitted = ahead_same && admits(
          s1_valid[l-1],
          s1[l-1].sop,
          s1[l-1].drop_event,
          s1[l-1].ports,
          ahead_checked[l-1].storm,
          ahead_checked[l-1].outcome[0].fits,
          s1[l-1].eop,
          s1[l-1].cells
      );
      assign hold_before_admitted = s2[l].same_queue && admits(
          s2_valid[l-1],
          s2[l-1].beat.sop,
          s2[l-1].beat.drop_event,
          s2[l-1].beat.ports,
          hold_checked[l-1].storm,
          hold_checked[l-1].outcome[0].fits,
          s2[l-1].beat.eop,
          s2[l-1].beat.cells
      );

      assign ahead_pair_ids[l] = largest_ids(ahead_first, ahead_mcast, ahead_ports);
      assign hold_pair_ids[l] = largest_ids(hold_first, hold_mcast, hold_ports);
    end

    // Unicast checks, index 1 with the lane before admitted into this queue
    outcome_t [1:0] ahead_outcome;
    outcome_t [1:0] hold_outcome;

    for (genvar c = 0; c < 2; c++) begin : g_case
      ltm_adm_check #(
          .FORWARDS(LANES)
      ) u_ahead_check (
          .cells           (s1[l].cells),
          .q_min           (s1[l].setting.q_min),
          .q_alpha         (s1[l].setting.q_alpha),
          .g_alpha         (s1[l].setting.g_alpha),
          .g_headroom_size (s1[l].setting.g_headroom),
          .lossless        (s1[l].setting.lossless),
          .egress_pool     (s1[l].setting.egress_pool),
          .ingress_pool    (s1[l].setting.ingress_pool),
          .q_resv          (ahead_q_resv[l]),
          .q_shared        (ahead_q_shared[l]),
          .q_leave         (ahead_q_leave[l]),
          .q_add_resv      (q_add_resv),
          .q_add_shared    (q_add_shared),
          .g_shared        (ahead_g_shared[l]),
          .g_headroom      (ahead_g_headroom[l]),
          .g_leave         (ahead_g_leave[l]),
          .g_add_shared    (g_add_shared),
          .g_add_headroom  (g_add_headroom),
          .egress_use      (egress_use),
          .egress_add      (fwd_egress),
          .egress_leave    (pool_leave_ahead),
          .ingress_use     (ingress_use),
          .ingress_add     (fwd_ingress),
          .ingress_leave   (ahead_i_leave),
          .pair_cells      (ahead_pair_cells),
          .pair_resv       (c != 0),
          .pair_egress     (ahead_pair_egress),
          .pair_ingress    (ahead_pair_ingress),
          .fits            (ahead_outcome[c].fits),
          .resv            (ahead_outcome[c].resv),
          .over            (ahead_outcome[c].over),
          .headroom        (ahead_outcome[c].headroom),
          .group_fits      (ahead_outcome[c].group_fits),
          .seen_g_shared   (ahead_outcome[c].seen_g_shared),
          .seen_g_headroom (ahead_outcome[c].seen_g_headroom),
          .seen_ingress_use(ahead_outcome[c].seen_ingress_use)
      );

      ltm_adm_check #(
          .FORWARDS(LANES)
      ) u_hold_check (
          .cells           (s2[l].beat.cells),
          .q_min           (s2[l].beat.setting.q_min),
          .q_alpha         (s2[l].beat.setting.q_alpha),
          .g_alpha         (s2[l].beat.setting.g_alpha),
          .g_headroom_size (s2[l].beat.setting.g_headroom),
          .lossless        (s2[l].beat.setting.lossless),
          .egress_pool     (s2[l].beat.setting.egress_pool),
          .ingress_pool    (s2[l].beat.setting.ingress_pool),
          .q_resv          (hold_q_resv[l]),
          .q_shared        (hold_q_shared[l]),
          .q_leave         (hold_q_leave[l]),
          .q_add_resv      ('0),
          .q_add_shared    ('0),
          .g_shared        (hold_g_shared[l]),
          .g_headroom      (hold_g_headroom[l]),
          .g_leave         (hold_g_leave[l]),
          .g_add_shared    ('0),
          .g_add_headroom  ('0),
          .egress_use      (egress_use),
          .egress_add      ('0),
          .egress_leave    (pool_leave_hold),
          .ingress_use     (ingress_use),
          .ingress_add     ('0),
          .ingress_leave   (hold_i_leave),
          .pair_cells      (hold_pair_cells),
          .pair_resv       (c != 0),
          .pair_egress     (hold_pair_egress),
          .pair_ingress    (hold_pair_ingress),
          .fits            (hold_outcome[c].fits),
          .resv            (hold_outcome[c].resv),
          .over            (hold_outcome[c].over),
          .headroom        (hold_outcome[c].headroom),
          .group_fits      (hold_outcome[c].group_fits),
          .seen_g_shared   (hold_outcome[c].seen_g_shared),
          .seen_g_headroom (hold_outcome[c].seen_g_headroom),
          .seen_ingress_use(hold_outcome[c].seen_ingress_use)
      );
    end

    // Replica checks
    alpha_t ahead_mc_alpha[NUM_PORTS];
    alpha_t hold_mc_alpha[NUM_PORTS];
    occ_t ahead_mc_count[NUM_PORTS];
    occ_t hold_mc_count[NUM_PORTS];
    logic [PKT_CELLS_W:0] ahead_mc_out[NUM_PORTS];
    logic [PKT_CELLS_W:0] hold_mc_out[NUM_PORTS];
    cells_t [LANES-1:0] hold_mc_add[NUM_PORTS];
    logic [NUM_PORTS-1:0] ahead_queue_ok;
    logic [NUM_PORTS-1:0] hold_queue_ok;
    logic [NUM_PORTS-1:0] ahead_replica_fits;
    logic [NUM_PORTS-1:0] hold_replica_fits;

    always_comb begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        ahead_mc_alpha[p] = s1[l].mc_alpha[p];
        hold_mc_alpha[p]  = s2[l].beat.mc_alpha[p];
        ahead_mc_count[p] = ahead_mc_shared[l][p];
        hold_mc_count[p]  = hold_mc_shared[l][p];
        ahead_mc_out[p]   = ahead_mc_leave[l][p];
        hold_mc_out[p]    = hold_mc_leave[l][p];
        hold_mc_add[p]    = '0;
      end
    end

    ltm_adm_mcast_check #(
        .FORWARDS(LANES)
    ) u_ahead_mcast_check (
        .cells        (s1[l].cells),
        .replica_cells(s1[l].replica_cells),
        .q_alpha      (ahead_mc_alpha),
        .egress_pool  (s1[l].setting.egress_pool),
        .q_shared     (ahead_mc_count),
        .q_leave      (ahead_mc_out),
        .q_add_shared (mc_add),
        .egress_use   (egress_use),
        .egress_add   (fwd_egress),
        .pair_cells   (ahead_pair_mc),
        .pair_egress  (ahead_pair_egress),
        .queue_ok     (ahead_queue_ok),
        .replica_fits (ahead_replica_fits)
    );

    ltm_adm_mcast_check #(
        .FORWARDS(LANES)
    ) u_hold_mcast_check (
        .cells        (s2[l].beat.cells),
        .replica_cells(s2[l].beat.replica_cells),
        .q_alpha      (hold_mc_alpha),
        .egress_pool  (s2[l].beat.setting.egress_pool),
        .q_shared     (hold_mc_count),
        .q_leave      (hold_mc_out),
        .q_add_shared (hold_mc_add),
        .egress_use   (egress_use),
        .egress_add   ('0),
        .pair_cells   (hold_pair_mc),
        .pair_egress  (hold_pair_egress),
        .queue_ok     (hold_queue_ok),
        .replica_fits (hold_replica_fits)
    );

    // Storms of the beat's class on every port, and the marking draws
    logic [NUM_PORTS-1:0] ahead_storm;
    logic [NUM_PORTS-1:0] hold_storm;
    chances_t ahead_chances;
    logic [NUM_PORTS-1:0] ahead_hit;
    logic [NUM_PORTS-1:0] hold_hit;
    logic [NUM_PORTS-1:0] ahead_enable;
    logic [NUM_PORTS-1:0] ahead_drop;
    logic [NUM_PORTS-1:0] hold_enable;
    logic [NUM_PORTS-1:0] hold_drop;

    always_comb begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        ahead_storm[p] = (storm[p*NUM_CLASSES+:NUM_CLASSES] & s1[l].class_sel) != '0;
        hold_storm[p] = (storm[p*NUM_CLASSES+:NUM_CLASSES] & s2[l].beat.class_sel) != '0;
        ahead_chances[p] =
            chance_of(s1_ramps[l][p], s1[l].setting.ecn[p].slope, s1[l].setting.ecn[p].pmax);
        ahead_hit[p] = chance_t'(draw[l][p]) < ahead_chances[p];
        hold_hit[p] = chance_t'(draw[l][p]) < s2[l].chances[p];
        ahead_enable[p] = s1[l].setting.ecn[p].enable;
        ahead_drop[p] = s1[l].setting.ecn[p].drop;
        hold_enable[p] = s2[l].beat.setting.ecn[p].enable;
        hold_drop[p] = s2[l].beat.setting.ecn[p].drop;
      end
    end

    always_comb begin
      ahead_checked[l] = '{
          beat: s1[l],
          chances: ahead_chances,
          outcome: ahead_outcome,
          same_queue: ahead_same,
          before_admitted: ahead_before_admitted,
          queue_ok: ahead_queue_ok,
          replica_fits: ahead_replica_fits,
          storm: ahead_storm,
          ecn_mark: s1[l].ect ? ahead_enable & ahead_hit : '0,
          ecn_drop: (s1[l].ect || s1[l].setting.lossless) ? '0 : ahead_drop & ahead_hit
      };
      hold_checked[l] = '{
          beat: s2[l].beat,
          chances: s2[l].chances,
          outcome: hold_outcome,
          same_queue: s2[l].same_queue,
          before_admitted: hold_before_admitted,
          queue_ok: hold_queue_ok,
          replica_fits: hold_replica_fits,
          storm: hold_storm,
          ecn_mark: s2[l].beat.ect ? hold_enable & hold_hit : '0,
          ecn_drop: (s2[l].beat.ect || s2[l].beat.setting.lossless) ? '0 : hold_drop & hold_hit
      };
    end
  end

  // S2 registers of both lanes move together
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= '0;
    end else if (s2_ready) begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2 <= s2_ready ? ahead_checked : hold_checked;
  end

  // S3 decisions. Lane l's outcome is selected by the admission of lane l - 1 into its queue,
  // registered with the beats.
  for (genvar l = 0; l < LANES; l++) begin : g_decide
    logic before_in_queue;
    outcome_t outcome;
    logic [COUNT_W-1:0] available;

    // A packet takes at most NUM_PORTS ids, and only the two-lane count runs past that
    if (l == 0) begin : g_first
      assign before_in_queue = 1'b0;
      if (AVAILABLE_W > COUNT_W) begin : g_clamp
        assign available = (replica_available > AVAILABLE_W'(NUM_PORTS)) ? COUNT_W'(NUM_PORTS)
            : COUNT_W'(replica_available);
      end else begin : g_whole
        assign available = replica_available;
      end
    end else begin : g_after
      logic [AVAILABLE_W-1:0] before_ids;
      logic [    COUNT_W-1:0] left;
      logic                   plenty;
      logic                   lacking;
      // The ECN drop of the lane before joins here, since its draw comes last in S2
      assign before_in_queue = s2[l].before_admitted &&
          (s2[l-1].ecn_drop & s2[l-1].beat.ports) == '0;
      assign before_ids = AVAILABLE_W'(hold_pair_ids[l]);

      // The lane before's id count comes from a popcount on the stage's tightest path, so
      // both bounds are compared beside the subtraction rather than on its result
      assign left = COUNT_W'(replica_available - before_ids);
      assign plenty = replica_available >= AVAILABLE_W'(NUM_PORTS)
          && replica_available - AVAILABLE_W'(NUM_PORTS) >= before_ids;
      assign lacking = replica_available < before_ids;
      assign available = plenty ? COUNT_W'(NUM_PORTS) : lacking ? '0 : left;
    end

    assign outcome = s2[l].outcome[before_in_queue];
    assign decided[l] = outcome;
    assign decided_case[l] = before_in_queue;

    ltm_adm_decide #(
        .COUNT_W(COUNT_W),
        .LANE   (l)
    ) u_decide (
        .clk                  (clk),
        .rst_n                (rst_n),
        .beat_valid           (s2_valid[l]),
        .beat_cell            (s2[l].beat.ptr),
        .beat_sop             (s2[l].beat.sop),
        .beat_eop             (s2[l].beat.eop),
        .beat_class           (s2[l].beat.dest[CLASS_W-1:0]),
        .beat_src_port        (s2[l].beat.src_port),
        .beat_pri             (s2[l].beat.pri),
        .beat_len             (s2[l].beat.len),
        .beat_cells           (s2[l].beat.cells),
        .beat_drop_event      (s2[l].beat.drop_event),
        .beat_fits            (outcome.fits),
        .beat_lossless        (s2[l].beat.setting.lossless),
        .beat_resv            (outcome.resv),
        .beat_over            (outcome.over),
        .beat_headroom        (outcome.headroom),
        .beat_ecn_mark        (s2[l].ecn_mark),
        .beat_ecn_drop        (s2[l].ecn_drop),
        .beat_ports           (s2[l].beat.ports),
        .beat_down            (s2[l].beat.down),
        .beat_mcast           (s2[l].beat.mcast),
        .beat_queue_ok        (s2[l].queue_ok),
        .beat_replica_fits    (s2[l].replica_fits),
        .beat_replica_cells   (s2[l].beat.replica_cells),
        .beat_group_fits      (outcome.group_fits),
        .beat_storm           (s2[l].storm),
        .beat_id_room         (id_room[l]),
        .beat_id_headroom_room(id_headroom_room[l]),
        .now                  (now),
        .replica_available    (available),
        .ready_own            (decide_ready[l]),
        .advance              (commit_on),
        .commit               (lane_commit[l]),
        .charge_valid         (charge_valid[l]),
        .charge_ports         (charge_ports[l]),
        .charge_class         (charge_class[l]),
        .charge_group         (charge_group[l]),
        .charge_resv          (charge_resv[l]),
        .charge_over          (charge_over[l]),
        .charge_headroom      (charge_headroom[l]),
        .charge_egress        (charge_egress[l]),
        .charge_ids           (charge_ids[l]),
        .charge_id_headroom   (charge_id_headroom[l]),
        .reverse_valid        (reverse_valid[l]),
        .reverse_ports        (reverse_ports[l]),
        .reverse_class        (reverse_class[l]),
        .reverse_class_sel    (reverse_class_sel[l]),
        .reverse_group        (reverse_group[l]),
        .reverse_cells        (reverse_cells[l]),
        .reverse_resv         (reverse_resv[l]),
        .reverse_over         (reverse_over[l]),
        .reverse_ids          (reverse_ids[l]),
        .link                 (link[l]),
        .drop_rel             (drop_rel[l]),
        .chain                (chain[l]),
        .chain_halves         (chain_halves[l]),
        .qevent               (qevent[l]),
        .reserve_valid        (reserve_valid[l]),
        .reserve_count        (reserve_count[l]),
        .cancel_valid         (cancel_valid[l]),
        .cancel_count         (cancel_count[l]),
        .event_pulse          (event_pulse[l]),
        .failure_held         (failure_held[l]),
        .busy_ports           (busy_ports[l])
    );
  end

endmodule
