// Cover points of admission's decisions on one lane: every row of the decision table,
// thresholds, ECN and ids
module ltm_adm_cover
  import ltm_pkg::*;
  import ltm_adm_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input logic clk,
    input logic rst_n,

    // First beat in the decision stage and the checks made on it
    input logic                   commit,
    input logic                   beat_valid,
    input logic                   beat_sop,
    input logic [ ADM_EV_W-1:0]   drop_event,
    input logic [NUM_PORTS-1:0]   ports,
    input logic [NUM_PORTS-1:0]   down,
    input logic [NUM_PORTS-1:0]   storm_ports,
    input logic                   mcast,
    input logic                   lossless,
    input logic                   fits,
    input logic                   group_fits,
    input logic [NUM_PORTS-1:0]   queue_ok,
    input logic [NUM_PORTS-1:0]   replica_fits,
    input logic                   ect,
    input ecn_setting_t [NUM_PORTS-1:0] ecn,
    input chances_t               chances,
    input logic [NUM_PORTS-1:0]   ecn_mark,
    input logic [NUM_PORTS-1:0]   ecn_drop,
    input logic [            3:0] id_room,
    input logic [            3:0] id_headroom_room,
    input logic [            3:0] available,

    // The decision's charge and the reversal of a failed packet
    input logic                   charge_valid,
    input logic [NUM_PORTS-1:0]   charge_ports,
    input logic                   charge_headroom,
    input logic [PKT_CELLS_W-1:0] charge_resv,
    input logic [PKT_CELLS_W-1:0] charge_over,
    input logic [            3:0] charge_ids,
    input logic                   charge_id_headroom,
    input logic                   reverse_valid,
    input group_t                 reverse_group,
    input logic [            3:0] reverse_ids,
    input logic                   fail_waiting,
    input occ_t                   g_headroom [NUM_GROUPS],
    input logic [            1:0] discharge_valid,
    input group_t                 egress_group,
    input group_t                 internal_group,
    input logic                   thresh_commit
);
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam chance_t ALWAYS = chance_t'(1) << PROB_W;

  logic                 decide;
  logic                 checked;
  logic                 reached;
  logic [NUM_PORTS-1:0] open_ports;
  logic [NUM_PORTS-1:0] passed;
  logic [NUM_PORTS-1:0] drawn;
  int                   drawn_count;
  int                   fit_count;
  int                   kept_count;
  logic                 ids_needed;

  // Replicas that passed their queue checks, then their ECN draws, then as many as the
  // egress pool takes
  assign decide = commit && beat_valid && beat_sop;
  assign checked = decide && drop_event == '0;
  assign open_ports = ports & ~storm_ports;
  assign reached = checked && open_ports != '0;
  assign passed = open_ports & (lossless ? '1 : queue_ok);
  assign drawn = passed & ~ecn_drop;
  assign drawn_count = $countones(drawn);
  assign fit_count = lossless ? int'(NUM_PORTS) : $countones(replica_fits);
  assign kept_count = (drawn_count < fit_count) ? drawn_count : fit_count;
  assign ids_needed = mcast && group_fits && kept_count >= 2;

  // ECN ramp of each port: a chance of zero, on the ramp, or always
  logic [NUM_PORTS-1:0] zero_chance;
  logic [NUM_PORTS-1:0] on_ramp;
  logic [NUM_PORTS-1:0] always_marked;
  logic [NUM_PORTS-1:0] enabled;
  logic [NUM_PORTS-1:0] drop_enabled;
  logic [NUM_PORTS-1:0] step;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      zero_chance[p]   = chances[p] == '0;
      always_marked[p] = chances[p] == ALWAYS;
      on_ramp[p]       = !zero_chance[p] && !always_marked[p];
      enabled[p]       = ecn[p].enable;
      drop_enabled[p]  = ecn[p].drop;
      step[p]          = ecn[p].kmax <= ecn[p].kmin;
    end
  end

  // Decision table, one point per row in order, both packet kinds where a row has both
  c_row_bad_length :
  cover property (decide && drop_event[EV_BAD_LEN]);

  c_row_empty_mask :
  cover property (decide && drop_event[EV_EMPTY_MASK]);

  c_row_port_down :
  cover property (decide && drop_event[EV_PORT_DOWN]);

  c_row_discard :
  cover property (decide && drop_event[EV_DISCARD]);

  c_row_storm :
  cover property (checked && ports != '0 && open_ports == '0);

  c_row_threshold_unicast :
  cover property (reached && !mcast && !lossless && !fits);

  c_row_threshold_group_mcast :
  cover property (reached && mcast && !lossless && !group_fits);

  c_row_lossless_unicast :
  cover property (reached && !mcast && lossless && !fits);

  c_row_lossless_group_mcast :
  cover property (reached && mcast && lossless && !group_fits);

  c_row_ecn_drop :
  cover property (reached && !mcast && fits && (ecn_drop & ports) != '0);

  c_row_no_replica :
  cover property (reached && mcast && !lossless && group_fits && passed == '0);

  c_row_ecn_drop_mcast :
  cover property (reached && mcast && !lossless && group_fits && passed != '0 && drawn == '0);

  c_row_group_ids_lossy :
  cover property (reached && ids_needed && !lossless && kept_count > int'(id_room));

  c_row_group_ids_lossless :
  cover property (reached && ids_needed && lossless && kept_count > int'(id_room) &&
                  drawn_count > int'(id_headroom_room));

  c_row_block_ids :
  cover property (reached && ids_needed && kept_count > int'(available) &&
                  (kept_count <= int'(id_room) ||
                   (lossless && kept_count <= int'(id_headroom_room))));

  c_row_admitted :
  cover property (commit && charge_valid);

  c_row_admitted_marked :
  cover property (commit && charge_valid && (ecn_mark & charge_ports) != '0);

  // Thresholds: headroom, the reserved split, ports taken out of a multicast mask
  c_lossless_to_headroom :
  cover property (commit && charge_valid && charge_headroom);

  c_reserved_and_shared :
  cover property (commit && charge_valid && charge_resv != '0 && charge_over != '0);

  c_mcast_one_port_left :
  cover property (commit && charge_valid && mcast && $onehot(charge_ports));

  c_mcast_port_down_taken_out :
  cover property (commit && charge_valid && mcast && down != '0 && charge_ids != '0);

  c_mcast_storm_taken_out :
  cover property (commit && charge_valid && mcast && storm_ports != '0 && charge_ids != '0);

  c_commit_meets_decision :
  cover property (thresh_commit && decide);

  // Replicas kept by an admitted multicast packet. The coverage data names a covergroup's
  // bins by its type alone, so lane 1 samples a type of its own. Lint takes the members added
  // to every covergroup for unused signals, and each sample argument for one that hides itself.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off VARHIDDEN */
  covergroup cg_replicas with function sample (int unsigned count);
    cp_count: coverpoint count {bins kept[] = {[2 : 8]};}
  endgroup

  covergroup cg_replicas_lane1 with function sample (int unsigned count);
    cp_count: coverpoint count {bins kept[] = {[2 : 8]};}
  endgroup
  /* verilator lint_on VARHIDDEN */
  /* verilator lint_on UNUSEDSIGNAL */

  logic replicas_kept;

  assign replicas_kept = rst_n && commit && charge_valid && charge_ids != '0;

  if (LANE == 0) begin : g_first
    cg_replicas u_replicas = new();

    always_ff @(posedge clk) begin
      if (replicas_kept) u_replicas.sample(32'(charge_ids));
    end
  end else begin : g_second
    cg_replicas_lane1 u_replicas = new();

    always_ff @(posedge clk) begin
      if (replicas_kept) u_replicas.sample(32'(charge_ids));
    end
  end

  c_ids_to_headroom :
  cover property (commit && charge_valid && charge_id_headroom);

  // ECN: marks on the ramp and at its end, a capable packet with no chance left unmarked,
  // and the step that a KMAX at or below KMIN makes
  c_mark_on_ramp :
  cover property (commit && charge_valid && (ecn_mark & charge_ports & on_ramp) != '0);

  c_mark_above_ramp :
  cover property (commit && charge_valid && (ecn_mark & charge_ports & always_marked) != '0);

  c_no_mark_below_ramp :
  cover property (commit && charge_valid && !mcast && ect &&
                  (charge_ports & enabled & zero_chance) != '0);

  c_ecn_drop_on_ramp :
  cover property (reached && (ecn_drop & ports & drop_enabled & on_ramp) != '0);

  c_ecn_step_marked :
  cover property (commit && charge_valid && (ecn_mark & charge_ports & step) != '0);

  c_ecn_step_below :
  cover property (commit && charge_valid && ect &&
                  (charge_ports & enabled & step & zero_chance) != '0);

  // Multicast replicas on their own ECN ramps, and the egress pool check over kept replicas
  c_mcast_replica_marked :
  cover property (commit && charge_valid && charge_ids != '0 && (ecn_mark & charge_ports) != '0);

  c_mcast_replica_ecn_dropped :
  cover property (commit && charge_valid && mcast && (passed & ecn_drop) != '0);

  c_mcast_egress_short :
  cover property (commit && charge_valid && mcast && !lossless && drawn_count > fit_count);

  // Failures after admission
  logic departure_of_group;

  assign departure_of_group = (discharge_valid[0] && egress_group == reverse_group) ||
      (discharge_valid[1] && internal_group == reverse_group);

  c_reversal_meets_departure :
  cover property (commit && reverse_valid && departure_of_group);

  c_reversal_with_headroom :
  cover property (commit && reverse_valid && g_headroom[reverse_group] != '0);

  c_reversal_gives_ids :
  cover property (commit && reverse_valid && reverse_ids != '0);

  c_two_failures_one_cycle :
  cover property (fail_waiting);

endmodule
