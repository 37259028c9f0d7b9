// Lane 1's decision against lane 0's packet of the same cycle at its largest charge, on every
// count the lanes share. Each assertion is one clocked expression, so the admission proofs
// bind this module as it is.
module ltm_adm_pair_check
  import ltm_pkg::*;
  import ltm_adm_pkg::*;
#(
    parameter int unsigned AVAILABLE_W = $clog2(LANES * NUM_PORTS + 1),
    // Pools, group limit, queue limits, replica queue limits and replica ids, each proved on
    // its own
    parameter bit          POOLS       = 1'b1,
    parameter bit          GROUPS      = 1'b1,
    parameter bit          QUEUES      = 1'b1,
    parameter bit          REPLICAS    = 1'b1,
    parameter bit          IDS         = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic commit,

    // Lane 0's first beat in the decision stage
    input logic                 before_valid,
    input logic                 before_sop,
    input logic [ADM_EV_W-1:0]  before_drop_event,
    input logic [   LEN_W-1:0]  before_len,
    input logic [NUM_PORTS-1:0] before_ports,
    input logic [  CLASS_W-1:0] before_class,

    // Lane 0's charge as decided
    input logic                 before_charge_valid,
    input logic [NUM_PORTS-1:0] before_charge_ports,
    input logic [  CLASS_W-1:0] before_charge_class,
    input cells_t               before_charge_over,

    // Lane 1's charge and the settings it was decided with
    input logic                                charge_valid,
    input logic        [      NUM_PORTS-1:0]   charge_ports,
    input logic        [        CLASS_W-1:0]   charge_class,
    input cells_t                              charge_resv,
    input cells_t                              charge_over,
    input logic                                charge_headroom,
    input pool_cells_t                         charge_egress,
    input logic        [                3:0]   charge_ids,
    input logic                                charge_id_headroom,
    input logic                                mcast,
    input logic                                lossless,
    input alpha_t                              q_alpha,
    input alpha_t      [      NUM_PORTS-1:0]   mc_alpha,
    input alpha_t                              g_alpha,
    input occ_t                                egress_pool,
    input occ_t                                ingress_pool,
    input ids_t                                id_pool,

    // Counts at the start of the decision cycle
    input occ_t                                q_shared_all  [NUM_QUEUES],
    input occ_t                                g_shared_now,
    input use_t                                egress_total,
    input pool_cells_t                         egress_pending,
    input occ_t                                ingress_use,
    input ids_t                                ids_used,
    input logic        [    AVAILABLE_W-1:0]   available
);

  // Lane 0's largest charges. A first beat dropped before the storm rule counts for nothing.
  logic counted;
  int   cells;
  int   ports;
  int   pair_egress;
  int   pair_ingress;
  int   pair_ids;

  assign counted = before_valid && before_sop && before_drop_event == '0;
  assign cells = (int'(before_len) + 255) >>> 8;
  assign ports = $countones(before_ports);
  assign pair_egress = counted ? int'(10'(cells) * 10'(ports)) : 0;
  assign pair_ingress = counted ? cells : 0;
  assign pair_ids = (counted && ports >= 2) ? ports : 0;

  // The egress pool use the decision saw still holds the departures that the counter takes
  // off one cycle late
  pool_cells_t pending_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_before <= '0;
    end else begin
      pending_before <= egress_pending;
    end
  end

  int egress_free;
  int ingress_free;

  assign egress_free = int'(egress_pool) - int'(egress_total) - int'(pending_before) - pair_egress;
  assign ingress_free = int'(ingress_pool) - int'(ingress_use) - pair_ingress;

  // Shared counts of lane 1's queues, each with lane 0's cells where it names the queue
  int   queue_seen   [NUM_QUEUES];
  logic unicast_over;
  logic replica_over;

  always_comb begin
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      logic named;
      named = counted && before_ports[port_of_queue(queue_t'(q))] &&
          before_class == q[CLASS_W-1:0];
      queue_seen[q] = int'(q_shared_all[q]) + (named ? cells : 0);
    end
  end

  // A unicast packet of lane 1 that still takes reserved cells in a queue that lane 0 has
  // just been charged to sees lane 0's exact charge there, because the block selects its
  // split and limit on lane 0's outcome
  queue_t target;
  logic   exact_queue;

  always_comb begin
    target = '0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      if (charge_ports[p]) target = {port_t'(p), charge_class};
    end
  end

  assign exact_queue = counted && before_charge_valid && before_charge_ports == charge_ports &&
      before_charge_class == charge_class && charge_resv != '0;

  always_comb begin
    int unicast_seen;
    unicast_seen = exact_queue ? int'(q_shared_all[target]) + int'(before_charge_over) :
        queue_seen[target];
    unicast_over = q_alpha <= ALPHA_MAX &&
        (unicast_seen + int'(charge_over)) <<< 7 > egress_free <<< q_alpha;
    replica_over = 1'b0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (charge_ports[p] && mc_alpha[p] <= ALPHA_MAX &&
          (queue_seen[{port_t'(p), charge_class}] + int'(charge_over)) <<< 7 >
          egress_free <<< mc_alpha[p]) begin
        replica_over = 1'b1;
      end
    end
  end

  // Lane 1's charges in this decision
  logic charge_on;
  logic shared_on;
  logic lossy_egress;
  logic ids_on;

  assign charge_on = rst_n && commit && charge_valid;
  assign shared_on = charge_on && !charge_headroom && charge_over != '0;
  assign lossy_egress = charge_on && !lossless && charge_egress != '0;
  assign ids_on = charge_on && charge_ids != '0;

  // Ingress shared pool, and the egress pool with every kept replica counted
  if (POOLS) begin : g_pools
    a_pair_ingress_free :
    assert property (@(posedge clk) !shared_on || int'(charge_over) <= ingress_free);

    a_pair_egress_free :
    assert property (@(posedge clk) !lossy_egress || int'(charge_egress) <= egress_free);
  end

  // The group's dynamic limit on the ingress pool
  if (GROUPS) begin : g_groups
    a_pair_group_limit :
    assert property (@(posedge clk) !shared_on || g_alpha > ALPHA_MAX ||
                     (int'(g_shared_now) + int'(charge_over)) <<< 7 <= ingress_free <<< g_alpha);
  end

  // Shared limit of the queue, or of every kept replica's queue
  if (QUEUES) begin : g_queues
    a_pair_queue_limit :
    assert property (@(posedge clk) !(shared_on && !lossless && !mcast) || !unicast_over);
  end

  if (REPLICAS) begin : g_replicas
    a_pair_replica_limit :
    assert property (@(posedge clk) !(shared_on && !lossless && mcast) || !replica_over);
  end

  // Replica ids, free ones and those in use
  if (IDS) begin : g_ids
    a_pair_ids_free :
    assert property (@(posedge clk) !ids_on || int'(charge_ids) + pair_ids <= int'(available));

    a_pair_ids_pool :
    assert property (@(posedge clk) !ids_on || charge_id_headroom ||
                     int'(ids_used) + pair_ids + int'(charge_ids) <= int'(id_pool));
  end

endmodule
