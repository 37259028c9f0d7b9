// Admission ports: enqueue, release and chain handshakes, link and append contents,
// replica reservations, replica ids per group and per-queue counter events
// Bound in the one-lane build only, so the two-lane build leaves the module unused
`ifdef LTM_TWO_LANE
`pragma diagnostic ignore="-Wunused-def"
`endif
module ltm_admission_check
  import ltm_pkg::*;
  import ltm_adm_pkg::*;
(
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
    input logic   [    HALVES-1:0] chain_halves,
    input logic                    link_valid,
    input cell_t                   link_cell,
    input cell_t                   link_next,
    input logic                    app_valid,
    input node_t                   app_node,
    input desc_t                   app_desc,
    input logic  [  NUM_PORTS-1:0] app_mask,
    input logic  [  NUM_PORTS-1:0] app_marks,

    // Replica reservations
    input logic       reserve_valid,
    input logic [3:0] reserve_count,
    input logic       cancel_valid,
    input logic [3:0] cancel_count,
    input logic [3:0] available,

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
    input logic                     commit,
    input logic                     charge_valid,
    input logic   [  NUM_PORTS-1:0] charge_ports,
    input logic   [    CLASS_W-1:0] charge_class,
    input logic                     mcast,
    input alpha_t                   mc_alpha       [ NUM_PORTS],
    input logic                     charge_headroom,
    input logic   [PKT_CELLS_W-1:0] charge_resv,
    input logic   [PKT_CELLS_W-1:0] charge_over,
    input logic                     beat_checked,
    input logic                     beat_ect,
    input logic   [  NUM_PORTS-1:0] beat_ports,
    input logic   [  NUM_PORTS-1:0] ecn_mark,
    input logic   [  NUM_PORTS-1:0] ecn_drop,
    input chances_t                 chances,
    input ecn_setting_t [NUM_PORTS-1:0] ecn,
    input logic                     lossless,
    input occ_t                     q_min,
    input alpha_t                   q_alpha,
    input alpha_t                   g_alpha,
    input occ_t                     g_headroom_size,
    input occ_t                     egress_pool,
    input occ_t                     ingress_pool,
    input logic   [PKT_CELLS_W+3:0] charge_egress,
    input occ_t                     q_resv_all     [NUM_QUEUES],
    input occ_t                     q_shared_all   [NUM_QUEUES],
    input occ_t                     g_shared_now,
    input occ_t                     g_headroom_now,
    input use_t                     egress_use,
    input occ_t                     ingress_use,
    input prob_t  [  NUM_PORTS-1:0] lfsr,

    // Replica ids: the decision's charge and cancel, its settings and the group counters
    input group_t       charge_group,
    input logic   [3:0] charge_ids,
    input logic         charge_id_headroom,
    input logic         reverse_valid,
    input group_t       reverse_group,
    input logic   [3:0] reverse_ids,
    input ids_t         id_limit,
    input ids_t         id_headroom_size,
    input ids_t         id_pool,
    input ids_t         shared_ids        [NUM_GROUPS],
    input ids_t         headroom_ids      [NUM_GROUPS],
    input ids_t         ids_used,
    input logic         id_pop_valid,
    input group_t       id_pop_group,

    // Lanes: the ready of every lane, the shared S2 stage and each lane's decision
    input logic          [LANES-1:0]               lane_enq_ready,
    input logic                                    s2_ready,
    input logic          [LANES-1:0]               lane_s2_valid,
    input checked_beat_t [LANES-1:0]               lane_s2,
    input outcome_t      [LANES-1:0]               lane_decided,
    input logic          [LANES-1:0]               lane_charge_valid,
    input group_t        [LANES-1:0]               lane_charge_group,
    input cells_t        [LANES-1:0]               lane_charge_resv,
    input cells_t        [LANES-1:0]               lane_charge_over,
    input logic          [LANES-1:0][ADM_EV_W-1:0] lane_event,
    input logic          [LANES-1:0]               lane_failure_held
);
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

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
  assert property (chain_valid |-> chain_lane == '0 && chain_halves != '0);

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
  assert property (app_valid |-> (app_marks & ~app_mask) == '0 &&
                   (app_mask == '0 || !app_desc.ce));

  // Reservations: within the counts, at most one per cycle, each ended once
  a_reserve_room :
  assert property (reserve_valid |-> reserve_count >= 4'd2 && reserve_count <= 4'd8 &&
                   reserve_count <= available);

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

  // Thresholds, on the counts at the start of the decision cycle
  logic charge_on;
  logic shared_on;
  int egress_free;
  int ingress_free;

  logic unicast_on;
  queue_t charge_queue;
  occ_t q_resv_now;
  occ_t q_shared_now;

  always_comb begin
    charge_queue = '0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      if (charge_ports[p]) charge_queue = {port_t'(p), charge_class};
    end
  end

  assign q_resv_now = q_resv_all[charge_queue];
  assign q_shared_now = q_shared_all[charge_queue];
  assign charge_on = commit && charge_valid;
  assign unicast_on = charge_on && !mcast;
  assign shared_on = charge_on && !charge_headroom && charge_over != '0;
  assign egress_free = int'(egress_pool) - int'(egress_use);
  assign ingress_free = int'(ingress_pool) - int'(ingress_use);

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
                   int'(q_resv_now) + int'(charge_resv) <= int'(q_min));

  a_resv_first :
  assert property (unicast_on && charge_over != '0 |->
                   int'(q_resv_now) + int'(charge_resv) >= int'(q_min));

  a_shared_within_ingress_free :
  assert property (shared_on |-> int'(charge_over) <= ingress_free);

  a_shared_within_egress_free :
  assert property (shared_on && !lossless |-> int'(charge_over) <= egress_free);

  // Lossy admission never takes the egress pool's use past its size, whatever the number of
  // replicas. Lossless packets skip the egress check and may.
  a_lossy_within_egress_pool :
  assert property (charge_on && !lossless && charge_egress != '0 |=>
                   int'(egress_use) <= int'($past(egress_pool)));

  a_egress_charge_replicas :
  assert property (charge_on && mcast |->
                   int'(charge_egress) == $countones(charge_ports) * int'(charge_over));

  a_queue_limit :
  assert property (shared_on && !mcast && !lossless && q_alpha <= ALPHA_MAX |->
                   (int'(q_shared_now) + int'(charge_over)) * 128 <= egress_free * (1 << q_alpha));

  // Every kept replica of a lossy multicast packet is within its own queue's limit
  logic replica_over;

  always_comb begin
    replica_over = 1'b0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (charge_ports[p] && mc_alpha[p] <= ALPHA_MAX &&
          (int'(q_shared_all[{port_t'(p), charge_class}]) + int'(charge_over)) * 128 >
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

  logic lfsr_dead;

  always_comb begin
    lfsr_dead = 1'b0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (lfsr[p] == '0) lfsr_dead = 1'b1;
    end
  end

  a_lfsr_live :
  assert property (!lfsr_dead);

  // Replica ids: a charge only with room for it, exactly R ids for R kept replicas
  logic id_charge_on;
  int   id_shared_now;
  int   id_headroom_now;

  assign id_charge_on = charge_on && charge_ids != '0;
  assign id_shared_now = int'(shared_ids[charge_group]);
  assign id_headroom_now = int'(headroom_ids[charge_group]);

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
                   int'(ids_used) + int'(charge_ids) <= int'(id_pool));

  a_id_headroom_room :
  assert property (id_charge_on && charge_id_headroom |-> lossless &&
                   id_headroom_now + int'(charge_ids) <= int'(id_headroom_size));

  // Ids given back never exceed those the group holds, and the pool use is their sum
  int id_leaving[NUM_GROUPS];
  logic id_short;
  int id_shared_sum;

  always_comb begin
    for (int unsigned g = 0; g < NUM_GROUPS; g++) id_leaving[g] = 0;
    if (commit && reverse_valid) id_leaving[reverse_group] += int'(reverse_ids);
    if (id_pop_valid) id_leaving[id_pop_group] += 1;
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

  // Each LFSR steps once per lane and cycle
  function automatic prob_t [NUM_PORTS-1:0] lfsr_advance(input prob_t [NUM_PORTS-1:0] value);
    for (int unsigned l = 0; l < LANES; l++) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        value[p] = {1'b0, value[p][PROB_W-1:1]} ^ (value[p][0] ? 16'hB400 : '0);
      end
    end
    return value;
  endfunction

  a_lfsr_lane_steps :
  assert property ($past(rst_n) |-> lfsr == lfsr_advance($past(lfsr)));

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    // A lane charges only packets of its own ingress ports, and the wrong-lane drop exists
    // only in the two-lane build
    a_lane_of_charge :
    assert property (lane_charge_valid[l] |->
                     lane_of_port(port_t'(lane_charge_group[l] >> PRI_W)) == lane_t'(l));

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

endmodule
