// Admission ports of one lane: enqueue, release and chain handshakes, link and append
// contents, replica reservations, replica ids per group and per-queue counter events. Lane 0's
// instance also checks what the lanes share: lockstep, decision order, LFSRs and the id pool.
module ltm_admission_check
  import ltm_pkg::*;
  import ltm_adm_pkg::*;
#(
    parameter int unsigned LANE        = 0,
    parameter int unsigned AVAILABLE_W = $clog2(LANES * NUM_PORTS + 1)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    init_done,
    input logic                    enq_valid,
    input logic                    enq_ready,
    input cell_t                   enq_cell,
    input logic                    enq_sop,
    input logic                    enq_eop,
    input logic                    drop_valid,
    input logic                    drop_ready,
    input cell_t                   drop_ptr,
    input tag_t                    drop_tag,
    input logic                    drop_charged,
    input logic                    chain_valid,
    input logic                    chain_ready,
    input cell_t                   chain_head,
    input logic  [PKT_CELLS_W-1:0] chain_cells,
    input tag_t                    chain_tag,
    input lane_t                   chain_lane,
    input logic  [     HALVES-1:0] chain_halves,
    input logic                    link_valid,
    input cell_t                   link_cell,
    input cell_t                   link_next,
    input logic                    app_valid,
    input node_t                   app_node,
    input desc_t                   app_desc,
    input logic  [  NUM_PORTS-1:0] app_mask,
    input logic  [  NUM_PORTS-1:0] app_marks,

    // Replica reservations
    input logic                   reserve_valid,
    input logic [            3:0] reserve_count,
    input logic                   cancel_valid,
    input logic [            3:0] cancel_count,
    input logic [AVAILABLE_W-1:0] available,

    // Per-queue counter events, and the mask of the first beat in the decision stage
    input logic                 dec_valid,
    input logic [NUM_PORTS-1:0] dec_kept,
    input logic [NUM_PORTS-1:0] dec_threshold,
    input logic [NUM_PORTS-1:0] dec_lossless,
    input logic [NUM_PORTS-1:0] dec_stream,
    input logic [NUM_PORTS-1:0] dec_down,
    input logic [NUM_PORTS-1:0] dec_storm,
    input logic [NUM_PORTS-1:0] dec_ce,
    input logic [NUM_PORTS-1:0] decided_mask,
    input logic                 decided_first,
    input logic                 fail_valid,
    input logic [NUM_PORTS-1:0] fail_ports,

    // Decision stage: the charge, the packet's settings and the counts it was decided on
    input logic                           commit,
    input logic                           charge_valid,
    input logic         [  NUM_PORTS-1:0] charge_ports,
    input logic         [    CLASS_W-1:0] charge_class,
    input logic                           mcast,
    input alpha_t       [  NUM_PORTS-1:0] mc_alpha,
    input logic                           charge_headroom,
    input logic         [PKT_CELLS_W-1:0] charge_resv,
    input logic         [PKT_CELLS_W-1:0] charge_over,
    input logic                           beat_checked,
    input logic                           beat_ect,
    input logic         [  NUM_PORTS-1:0] beat_ports,
    input logic         [  NUM_PORTS-1:0] ecn_mark,
    input logic         [  NUM_PORTS-1:0] ecn_drop,
    input chances_t                       chances,
    input ecn_setting_t [  NUM_PORTS-1:0] ecn,
    input logic                           lossless,
    input occ_t                           q_min,
    input alpha_t                         q_alpha,
    input alpha_t                         g_alpha,
    input occ_t                           g_headroom_size,
    input occ_t                           egress_pool,
    input occ_t                           ingress_pool,
    input logic         [PKT_CELLS_W+3:0] charge_egress,
    input occ_t                           q_resv_all     [NUM_QUEUES],
    input occ_t                           q_shared_all   [NUM_QUEUES],
    input occ_t                           g_shared_now,
    input occ_t                           g_headroom_now,
    input use_t                           egress_use,
    input occ_t                           ingress_use,
    // Terms that only lane 0's instance or only a later lane reads
    /* verilator lint_off UNUSEDSIGNAL */
    input prob_t        [  NUM_PORTS-1:0] lfsr,
    input pool_cells_t                    egress_pending,

    // Replica ids: the decision's charge and cancel, its settings and the group counters
    input group_t              charge_group,
    input logic   [       3:0] charge_ids,
    input logic                charge_id_headroom,
    input ids_t                id_limit,
    input ids_t                id_headroom_size,
    input ids_t                id_pool,
    input ids_t                shared_ids        [NUM_GROUPS],
    input ids_t                headroom_ids      [NUM_GROUPS],
    input ids_t                ids_used,
    input logic   [HALVES-1:0] id_pop_valid,
    input group_t [HALVES-1:0] id_pop_group,

    // Lanes: the handshake of every lane, the shared S2 stage and each lane's decision
    input logic          [LANES-1:0]                lane_enq_valid,
    input logic          [LANES-1:0]                lane_enq_ready,
    input logic                                     s2_ready,
    input logic          [LANES-1:0]                lane_s2_valid,
    input checked_beat_t [LANES-1:0]                lane_s2,
    input outcome_t      [LANES-1:0]                lane_decided,
    input logic          [LANES-1:0]                lane_charge_valid,
    input group_t        [LANES-1:0]                lane_charge_group,
    input cells_t        [LANES-1:0]                lane_charge_resv,
    input cells_t        [LANES-1:0]                lane_charge_over,
    input logic          [LANES-1:0][NUM_PORTS-1:0] lane_charge_ports,
    input logic          [LANES-1:0][  CLASS_W-1:0] lane_charge_class,
    input logic          [LANES-1:0]                lane_charge_headroom,
    input pool_cells_t   [LANES-1:0]                lane_charge_egress,
    input logic          [LANES-1:0][          3:0] lane_charge_ids,
    input logic          [LANES-1:0]                lane_charge_id_headroom,
    input logic          [LANES-1:0][ ADM_EV_W-1:0] lane_event,
    input logic          [LANES-1:0]                lane_failure_held,
    input logic          [LANES-1:0]                lane_reverse_valid,
    input group_t        [LANES-1:0]                lane_reverse_group,
    input logic          [LANES-1:0][          3:0] lane_reverse_ids,
    input logic          [LANES-1:0]                lane_reserve_valid,
    input logic          [LANES-1:0][          3:0] lane_reserve_count
    /* verilator lint_on UNUSEDSIGNAL */
);
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Charge of the lane before in the same cycle, which this lane's counts take in first, and
  // the egress charge of a later lossless packet, which may pass the pool
  logic                        before_valid;
  logic                        before_mcast;
  logic        [NUM_PORTS-1:0] before_ports;
  logic        [  CLASS_W-1:0] before_class;
  cells_t                      before_resv;
  cells_t                      before_over;
  logic                        before_headroom;
  pool_cells_t                 before_egress;
  logic        [          3:0] before_ids;
  logic                        before_id_headroom;
  pool_cells_t                 later_lossless_egress;
  int                          before_reserve;

  if (LANE > 0) begin : g_before
    assign before_valid       = lane_charge_valid[LANE-1];
    assign before_mcast       = lane_s2[LANE-1].beat.mcast;
    assign before_ports       = lane_charge_ports[LANE-1];
    assign before_class       = lane_charge_class[LANE-1];
    assign before_resv        = lane_charge_resv[LANE-1];
    assign before_over        = lane_charge_over[LANE-1];
    assign before_headroom    = lane_charge_headroom[LANE-1];
    assign before_egress      = lane_charge_egress[LANE-1];
    assign before_ids         = lane_charge_ids[LANE-1];
    assign before_id_headroom = lane_charge_id_headroom[LANE-1];
    assign before_reserve     = lane_reserve_valid[LANE-1] ? int'(lane_reserve_count[LANE-1]) : 0;
  end else begin : g_first_lane
    assign before_valid       = 1'b0;
    assign before_mcast       = 1'b0;
    assign before_ports       = '0;
    assign before_class       = '0;
    assign before_resv        = '0;
    assign before_over        = '0;
    assign before_headroom    = 1'b0;
    assign before_egress      = '0;
    assign before_ids         = '0;
    assign before_id_headroom = 1'b0;
    assign before_reserve     = 0;
  end

  if (LANE + 1 < LANES) begin : g_later
    assign later_lossless_egress = (commit && lane_charge_valid[LANE+1] &&
                                    lane_s2[LANE+1].beat.setting.lossless) ?
        lane_charge_egress[LANE+1] : '0;
  end else begin : g_last_lane
    assign later_lossless_egress = '0;
  end

  // Handshakes, the enqueue one binding the source only from init_done on
  ltm_handshake_check #(
      .WIDTH(CELL_W + 2)
  ) u_enq_check (
      .clk  (clk),
      .rst_n(rst_n && init_done),
      .valid(enq_valid),
      .ready(enq_ready),
      .data ({enq_cell, enq_sop, enq_eop})
  );

  ltm_handshake_check #(
      .WIDTH(CELL_W + TAG_W + 1)
  ) u_drop_check (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(drop_valid),
      .ready(drop_ready),
      .data ({drop_ptr, drop_tag, drop_charged})
  );

  ltm_handshake_check #(
      .WIDTH(CELL_W + PKT_CELLS_W + TAG_W)
  ) u_chain_check (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(chain_valid),
      .ready(chain_ready),
      .data ({chain_head, chain_cells, chain_tag})
  );

  // Enqueue stays closed until the cell pool is initialised
  a_closed_before_init :
  assert property (!init_done |-> !enq_ready);

  // Drops and partial chains never carry a charge
  a_drop_uncharged :
  assert property (drop_valid |-> !drop_charged && !drop_tag.mcast && !drop_tag.resv);

  a_chain_size :
  assert property (chain_valid |-> chain_cells != '0 && chain_cells <= PKT_CELLS_W'(MAX_PKT_CELLS));

  // A failed packet names the lane of its cell links and at least one half that took them
  a_chain_lane :
  assert property (chain_valid |-> chain_lane == lane_t'(LANE) && chain_halves != '0);

  // Link writes and appends
  a_link_known :
  assert property (!$isunknown(link_valid) && !$isunknown(app_valid));

  a_link_data_known :
  assert property (link_valid |-> !$isunknown({link_cell, link_next}));

  a_link_no_loop :
  assert property (link_valid |-> link_cell != link_next);

  a_app_data_known :
  assert property (app_valid |-> !$isunknown({app_node, app_desc}));

  a_app_unicast :
  assert property (app_valid && app_mask == '0 |-> app_node == {1'b0, app_desc.head} &&
                   !app_desc.mcast && app_desc.rcount_m1 == '0);

  a_app_multicast :
  assert property (app_valid && app_mask != '0 |-> app_desc.mcast && $countones(
      app_mask
  ) >= 2 && int'(app_desc.rcount_m1) == $countones(
      app_mask
  ) - 1 && app_desc.resv_cells == '0);

  // Replica marks only on kept replicas, the descriptor's mark only on a single queue
  a_app_marks :
  assert property (app_valid |-> (app_marks & ~app_mask) == '0 && (app_mask == '0 || !app_desc.ce));

  // Reservations: within the counts, at most one per cycle, each ended once
  a_reserve_room :
  assert property (reserve_valid |-> reserve_count >= 4'd2 && reserve_count <= 4'd8 &&
                   int'(reserve_count) <= int'(available) - before_reserve);

  a_cancel_count :
  assert property (cancel_valid |-> cancel_count >= 4'd2 && cancel_count <= 4'd8);

  int reserved_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved_open <= 0;
    end else begin
      reserved_open <= reserved_open + int'(reserve_valid) - int'(cancel_valid) -
          int'(app_valid && app_mask != '0);
    end
  end

  a_reserved_open :
  assert property (reserved_open >= 0 && reserved_open <= 2);

  // Counter events: every port of the packet's mask in exactly one cause, no other port
  logic [NUM_PORTS-1:0] dec_mask;
  logic                 dec_one_cause;

  always_ff @(posedge clk) begin
    if (commit && decided_first) dec_mask <= decided_mask;
  end

  always_comb begin
    dec_one_cause = dec_mask != '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      int causes;
      causes = int'(dec_kept[p]) + int'(dec_threshold[p]) + int'(dec_lossless[p]) +
          int'(dec_stream[p]) + int'(dec_down[p]) + int'(dec_storm[p]);
      if (causes != int'(dec_mask[p])) dec_one_cause = 1'b0;
    end
  end

  a_dec_one_cause :
  assert property (dec_valid |-> dec_one_cause);

  a_dec_marks_kept :
  assert property (dec_valid |-> (dec_ce & ~dec_kept) == '0);

  a_fail_ports :
  assert property (fail_valid |-> fail_ports != '0);

  a_app_len :
  assert property (app_valid |-> app_desc.len != '0 && app_desc.len <= LEN_W'(MAX_PKT_BYTES));

  a_app_resv :
  assert property (app_valid |-> app_desc.resv_cells <= cells_of_len(app_desc.len));

  // Thresholds, on the counts at the start of the decision cycle with the exact charge of the
  // lane before. That lane's packet was counted at its largest charge, so these hold too.
  logic charge_on;
  logic shared_on;
  int egress_free;
  int ingress_free;

  logic unicast_on;
  queue_t charge_queue;
  int q_resv_now;
  int q_shared_now;
  int q_shared_seen[NUM_QUEUES];
  int before_resv_q[NUM_QUEUES];
  logic before_on;

  assign before_on = commit && before_valid;

  always_comb begin
    charge_queue = '0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      if (charge_ports[p]) charge_queue = {port_t'(p), charge_class};
    end
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      logic named;
      named = before_on && before_ports[port_of_queue(queue_t'(q))] &&
          before_class == q[CLASS_W-1:0];
      q_shared_seen[q] = int'(q_shared_all[q]) + (named ? int'(before_over) : 0);
      before_resv_q[q] = (named && !before_mcast) ? int'(before_resv) : 0;
    end
  end

  assign q_resv_now = int'(q_resv_all[charge_queue]) + before_resv_q[charge_queue];
  assign q_shared_now = q_shared_seen[charge_queue];
  assign charge_on = commit && charge_valid;
  assign unicast_on = charge_on && !mcast;
  assign shared_on = charge_on && !charge_headroom && charge_over != '0;
  assign egress_free = int'(egress_pool) - int'(egress_use) - (before_on ? int'(before_egress) : 0);
  assign ingress_free = int'(ingress_pool) - int'(ingress_use) -
      ((before_on && !before_headroom) ? int'(before_over) : 0);

  a_lossy_not_headroom :
  assert property (charge_on && charge_headroom |-> lossless);

  a_headroom_within_size :
  assert property (charge_on && charge_headroom |->
                   int'(g_headroom_now) + int'(charge_over) <= int'(g_headroom_size));

  a_charge_ports :
  assert property (charge_on |-> charge_ports != '0 && (mcast || $onehot(charge_ports)));

  a_mcast_shared :
  assert property (charge_on && mcast |-> charge_resv == '0);

  a_resv_within_min :
  assert property (unicast_on && charge_resv != '0 |->
                   q_resv_now + int'(charge_resv) <= int'(q_min));

  a_resv_first :
  assert property (unicast_on && charge_over != '0 |->
                   q_resv_now + int'(charge_resv) >= int'(q_min));

  a_shared_within_ingress_free :
  assert property (shared_on |-> int'(charge_over) <= ingress_free);

  a_shared_within_egress_free :
  assert property (shared_on && !lossless |-> int'(charge_over) <= egress_free);

  // Lossy admission never takes the egress pool's use past its size, whatever the number of
  // replicas. Lossless packets skip the egress check and may.
  a_lossy_within_egress_pool :
  assert property (charge_on && !lossless && charge_egress != '0 |=> int'(egress_use) <= int'($past(
      egress_pool
  )) + int'($past(
      later_lossless_egress
  )));

  a_egress_charge_replicas :
  assert property (charge_on && mcast |-> int'(charge_egress) == $countones(
      charge_ports
  ) * int'(charge_over));

  a_queue_limit :
  assert property (shared_on && !mcast && !lossless && q_alpha <= ALPHA_MAX |->
                   (q_shared_now + int'(charge_over)) * 128 <= egress_free * (1 << q_alpha));

  // Every kept replica of a lossy multicast packet is within its own queue's limit
  logic replica_over;

  always_comb begin
    replica_over = 1'b0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (charge_ports[p] && mc_alpha[p] <= ALPHA_MAX &&
          (q_shared_seen[{port_t'(p), charge_class}] + int'(charge_over)) * 128 >
          egress_free * (1 << mc_alpha[p])) begin
        replica_over = 1'b1;
      end
    end
  end

  a_replica_limit :
  assert property (shared_on && mcast && !lossless |-> !replica_over);

  a_group_limit :
  assert property (shared_on && g_alpha <= ALPHA_MAX |->
                   (int'(g_shared_now) + int'(charge_over)) * 128 <= ingress_free * (1 << g_alpha));

  // The interface's rule for a later lane: the lane before at its largest charge on every
  // count the lanes share
  if (LANE > 0) begin : g_pair_rule
    ltm_adm_pair_check #(
        .AVAILABLE_W(AVAILABLE_W)
    ) u_pair_check (
        .clk               (clk),
        .rst_n             (rst_n),
        .commit            (commit),
        .before_valid      (lane_s2_valid[LANE-1]),
        .before_sop        (lane_s2[LANE-1].beat.sop),
        .before_drop_event (lane_s2[LANE-1].beat.drop_event),
        .before_len        (lane_s2[LANE-1].beat.len),
        .before_ports      (lane_s2[LANE-1].beat.ports),
        .before_class      (lane_s2[LANE-1].beat.dest[CLASS_W-1:0]),
        .before_charge_valid(lane_charge_valid[LANE-1]),
        .before_charge_ports(lane_charge_ports[LANE-1]),
        .before_charge_class(lane_charge_class[LANE-1]),
        .before_charge_over(lane_charge_over[LANE-1]),
        .charge_valid      (charge_valid),
        .charge_ports      (charge_ports),
        .charge_class      (charge_class),
        .charge_resv       (charge_resv),
        .charge_over       (charge_over),
        .charge_headroom   (charge_headroom),
        .charge_egress     (charge_egress),
        .charge_ids        (charge_ids),
        .charge_id_headroom(charge_id_headroom),
        .mcast             (mcast),
        .lossless          (lossless),
        .q_alpha           (q_alpha),
        .mc_alpha          (mc_alpha),
        .g_alpha           (g_alpha),
        .egress_pool       (egress_pool),
        .ingress_pool      (ingress_pool),
        .id_pool           (id_pool),
        .q_shared_all      (q_shared_all),
        .g_shared_now      (g_shared_now),
        .egress_total      (egress_use),
        .egress_pending    (egress_pending),
        .ingress_use       (ingress_use),
        .ids_used          (ids_used),
        .available         (available)
    );
  end

  // ECN marks and drops, each on its own port's ramp
  localparam chance_t ALWAYS = chance_t'(1) << PROB_W;

  logic [NUM_PORTS-1:0] ecn_enable;
  logic [NUM_PORTS-1:0] ecn_drop_enable;
  logic [NUM_PORTS-1:0] step_odd;
  logic [NUM_PORTS-1:0] never;
  logic [NUM_PORTS-1:0] always_on;
  logic [NUM_PORTS-1:0] over_pmax;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      ecn_enable[p] = ecn[p].enable;
      ecn_drop_enable[p] = ecn[p].drop;
      step_odd[p] = ecn[p].kmax <= ecn[p].kmin && chances[p] != '0 && chances[p] != ALWAYS;
      never[p] = chances[p] == '0;
      always_on[p] = chances[p] == ALWAYS;
      over_pmax[p] = chances[p] > chance_t'(ecn[p].pmax);
    end
  end

  a_mark_capable :
  assert property (charge_on && ecn_mark != '0 |-> beat_ect && (ecn_mark & ~ecn_enable) == '0);

  a_ecn_drop_lossy :
  assert property (commit && beat_checked && ecn_drop != '0 |->
                   !beat_ect && !lossless && (ecn_drop & ~ecn_drop_enable) == '0);

  a_ecn_drop_uncharged :
  assert property (commit && beat_checked && !mcast && (ecn_drop & beat_ports) != '0 |->
                   !charge_valid);

  a_ecn_drop_not_kept :
  assert property (charge_on && mcast |-> (charge_ports & ecn_drop) == '0);

  // A ramp whose ECN_KMAX is not above ECN_KMIN is a step at ECN_KMIN, so its probability is
  // never or always, and those two never miss
  a_ramp_step :
  assert property (beat_checked |-> step_odd == '0);

  a_chance_never :
  assert property (beat_checked |-> ((ecn_mark | ecn_drop) & never) == '0);

  a_chance_always :
  assert property (beat_checked && beat_ect |-> (ecn_mark & always_on & ecn_enable) ==
                   (always_on & ecn_enable));

  a_chance_within_pmax :
  assert property (beat_checked |-> (over_pmax & ~always_on) == '0);

  // Replica ids: a charge only with room for it, exactly R ids for R kept replicas
  logic id_charge_on;
  int   id_shared_now;
  int   id_headroom_now;
  int   id_used_now;

  assign id_charge_on = charge_on && charge_ids != '0;
  assign id_shared_now = int'(shared_ids[charge_group]);
  assign id_headroom_now = int'(headroom_ids[charge_group]);
  assign id_used_now = int'(ids_used) + ((before_on && !before_id_headroom) ? int'(before_ids) : 0);

  logic [3:0] kept_count;

  always_comb begin
    kept_count = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) kept_count = kept_count + 4'(charge_ports[p]);
  end

  a_id_charge_replicas :
  assert property (charge_on |-> charge_ids == ((mcast && kept_count >= 4'd2) ? kept_count : 4'd0));

  a_id_charge_reserved :
  assert property (commit && charge_valid |-> reserve_valid == (charge_ids != '0) &&
                   (!reserve_valid || reserve_count == charge_ids));

  a_id_shared_room :
  assert property (id_charge_on && !charge_id_headroom |->
                   id_shared_now + int'(charge_ids) <= int'(id_limit) &&
                   id_used_now + int'(charge_ids) <= int'(id_pool));

  a_id_headroom_room :
  assert property (id_charge_on && charge_id_headroom |-> lossless &&
                   id_headroom_now + int'(charge_ids) <= int'(id_headroom_size));

  // Each LFSR steps once per lane and cycle
  function automatic prob_t [NUM_PORTS-1:0] lfsr_advance(input prob_t [NUM_PORTS-1:0] value);
    for (int unsigned l = 0; l < LANES; l++) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        value[p] = {1'b0, value[p][PROB_W-1:1]} ^ (value[p][0] ? 16'hB400 : '0);
      end
    end
    return value;
  endfunction

  // What the lanes share, checked once
  if (LANE == 0) begin : g_shared
    // Ids given back never exceed those the group holds, and the pool use is their sum
    int id_leaving[NUM_GROUPS];
    logic id_short;
    int id_shared_sum;

    always_comb begin
      for (int unsigned g = 0; g < NUM_GROUPS; g++) id_leaving[g] = 0;
      for (int unsigned l = 0; l < LANES; l++) begin
        if (commit && lane_reverse_valid[l])
          id_leaving[lane_reverse_group[l]] += int'(lane_reverse_ids[l]);
      end
      for (int unsigned h = 0; h < HALVES; h++) begin
        if (id_pop_valid[h]) id_leaving[id_pop_group[h]] += 1;
      end
      id_short = 1'b0;
      id_shared_sum = 0;
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        if (id_leaving[g] > int'(shared_ids[g]) + int'(headroom_ids[g])) id_short = 1'b1;
        id_shared_sum += int'(shared_ids[g]);
      end
    end

    a_id_no_underflow :
    assert property (!id_short);

    a_id_pool_sum :
    assert property (int'(ids_used) == id_shared_sum);

    a_id_within_block :
    assert property (id_shared_sum <= int'(NUM_REPLICAS));

    // Lanes accept together, and a stall holds every lane's S2 beat
    a_lanes_ready_together :
    assert property (lane_enq_ready == '0 || lane_enq_ready == '1);

    a_lanes_hold_together :
    assert property (!s2_ready |=> $stable(lane_s2_valid));

    a_lanes_commit_together :
    assert property (commit |-> s2_ready && lane_s2_valid != '0);

    a_failure_held_known :
    assert property (!$isunknown(lane_failure_held));

    // Beats of every lane by acceptance cycle, from the handshake to commit. Beats accepted in
    // one cycle commit in one cycle, and no lane commits a beat while another lane still holds
    // one accepted earlier, so appends keep the acceptance order, lane 0 first in a cycle.
    localparam int TRACK = 8;

    longint             cycle;
    longint             stamp      [LANES] [TRACK];
    int                 track_head [LANES];
    int                 track_count[LANES];
    logic   [LANES-1:0] accepted;
    logic   [LANES-1:0] committed;

    assign accepted  = lane_enq_valid & lane_enq_ready;
    assign committed = commit ? lane_s2_valid : '0;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        cycle       <= 0;
        track_head  <= '{default: 0};
        track_count <= '{default: 0};
      end else begin
        cycle <= cycle + 1;
        for (int unsigned l = 0; l < LANES; l++) begin
          if (accepted[l]) stamp[l][(track_head[l]+track_count[l])%TRACK] <= cycle;
          if (committed[l]) track_head[l] <= (track_head[l] + 1) % TRACK;
          track_count[l] <= track_count[l] + int'(accepted[l]) - int'(committed[l]);
        end
      end
    end

    for (genvar l = 0; l < LANES; l++) begin : g_track
      a_track_room :
      assert property (track_count[l] < TRACK);

      a_commit_accepted :
      assert property (committed[l] |-> track_count[l] > 0);

      a_commit_after_stages :
      assert property (committed[l] && track_count[l] > 0 |-> cycle - stamp[l][track_head[l]] >= 2);

      a_stall_holds_beat :
      assert property (lane_s2_valid[l] && !s2_ready |=> $stable(lane_s2[l].beat));

      for (genvar m = 0; m < LANES; m++) begin : g_other
        if (m != l) begin : g_pair
          a_commit_in_order :
          assert property (committed[l] && track_count[l] > 0 && track_count[m] > 0 |->
                         (committed[m] ? stamp[m][track_head[m]] == stamp[l][track_head[l]] :
                                         stamp[m][track_head[m]] > stamp[l][track_head[l]]));
        end
      end
    end

    a_lfsr_lane_steps :
    assert property ($past(rst_n) |-> lfsr == lfsr_advance($past(lfsr)));

    logic lfsr_dead;

    always_comb begin
      lfsr_dead = 1'b0;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (lfsr[p] == '0) lfsr_dead = 1'b1;
      end
    end

    a_lfsr_live :
    assert property (!lfsr_dead);

    for (genvar l = 0; l < LANES; l++) begin : g_lane
      // A lane charges only packets of its own ingress ports, and the wrong-lane drop exists
      // only in the two-lane build
      a_lane_of_charge :
      assert property (lane_charge_valid[l] |-> lane_of_port(
          port_t'(lane_charge_group[l] >> PRI_W)
      ) == lane_t'(l));

      if (LANES == 1) begin : g_one_lane
        a_no_wrong_lane :
        assert property (!lane_event[l][EV_WRONG_LANE]);
      end

      a_lane_charge_size :
      assert property (lane_charge_valid[l] |->
                     int'(lane_charge_resv[l]) + int'(lane_charge_over[l]) <= int'(MAX_PKT_CELLS));

      if (l > 0) begin : g_after
        // The same-queue case names a unicast first beat of the lane before to this queue
        a_same_queue :
        assert property (lane_s2_valid[l] && lane_s2[l].same_queue |->
                       lane_s2_valid[l-1] && lane_s2[l-1].beat.sop &&
                       !lane_s2[l-1].beat.mcast && lane_s2[l-1].beat.dest == lane_s2[l].beat.dest);

        // The split follows the decision before it: a packet admitted past the queue minimum
        // leaves no reserved cells to the next lane's packet of the same queue
        a_split_after_before :
        assert property (commit && lane_charge_valid[l-1] && lane_charge_valid[l] &&
                       lane_s2[l].same_queue && lane_charge_over[l-1] != '0 |->
                       lane_charge_resv[l] == '0);

        a_outcome_select :
        assert property (lane_s2_valid[l] |-> lane_decided[l] ==
                       lane_s2[l].outcome[lane_charge_valid[l-1] && lane_s2[l].same_queue]);
      end else begin : g_first
        a_outcome_first :
        assert property (lane_s2_valid[l] |-> lane_decided[l] == lane_s2[l].outcome[0]);
      end
    end

  end

endmodule
