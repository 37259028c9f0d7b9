// Checker bound into ltm_mc_replicator: pass-through, replica ids, reservations
// and the side FIFO
module ltm_mc_replicator_check
  import ltm_pkg::*;
#(
    parameter  int unsigned SIDE_DEPTH      = 16,
    parameter  int unsigned REPLICA_W       = 12,
    parameter  int unsigned REPLICA_COUNT_W = 4,
    localparam int unsigned SLOT_COUNT_W    = $clog2(SIDE_DEPTH + 1),
    localparam int unsigned ID_COUNT_W      = $clog2(NUM_REPLICAS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Link path from admission
    input logic                   in_link_valid,
    input cell_t                  in_link_cell,
    input cell_t                  in_link_next,
    input logic                   in_app_valid,
    input queue_t                 in_app_queue,
    input node_t                  in_app_node,
    input desc_t                  in_app_desc,
    input logic   [NUM_PORTS-1:0] in_app_mask,

    // Link path to the queue link manager
    input logic                   out_link_valid,
    input cell_t                  out_link_cell,
    input cell_t                  out_link_next,
    input logic                   out_app_valid,
    input queue_t                 out_app_queue,
    input node_t                  out_app_node,
    input desc_t                  out_app_desc,
    input logic   [NUM_PORTS-1:0] out_app_mask,

    // Replica ids and reservations
    input logic [REPLICA_COUNT_W-1:0] available,
    input logic [   SLOT_COUNT_W-1:0] slots,
    input logic                       reserve_valid,
    input logic [REPLICA_COUNT_W-1:0] reserve_count,
    input logic                       cancel_valid,
    input logic [REPLICA_COUNT_W-1:0] cancel_count,
    input logic                       return_valid,
    input logic [      REPLICA_W-1:0] return_id,

    // Side FIFO, id list and idle report
    input logic                    side_empty,
    input logic                    side_full,
    input logic [SLOT_COUNT_W-1:0] side_count,
    input logic                    id_valid,
    input logic [  ID_COUNT_W-1:0] id_free_count,
    input logic                    replica_go,
    input logic [   NUM_PORTS-1:0] repl_idle
);
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Wide enough for any sum below, so a broken contract cannot wrap
  typedef logic signed [ID_COUNT_W+2:0] tally_t;

  logic                      in_unicast;
  logic                      in_mcast;
  logic   [   REPLICA_W-1:0] out_id;
  port_t                     out_port;
  tally_t                    in_replicas;
  tally_t                    in_spent;
  tally_t                    unspent;
  tally_t                    open_ids;
  tally_t                    expect_available;

  // Scoreboard: ids handed out and not yet returned, reserved ids not yet spent,
  // ids owed to packets already in the side FIFO, reserved slots not yet filled
  logic   [NUM_REPLICAS-1:0] id_out;
  tally_t                    out_count;
  tally_t                    resv_ids;
  tally_t                    owed_ids;
  tally_t                    resv_slots;
  tally_t                    held             [NUM_PORTS];

  assign in_unicast       = in_app_valid && (in_app_mask == '0);
  assign in_mcast         = in_app_valid && (in_app_mask != '0);
  assign out_id           = out_app_node[REPLICA_W-1:0];
  assign out_port         = port_of_queue(out_app_queue);
  assign in_replicas      = tally_t'($countones(in_app_mask));
  assign in_spent         = in_mcast ? in_replicas : tally_t'(0);
  assign unspent          = resv_ids - owed_ids;
  assign open_ids         = tally_t'(id_free_count) - resv_ids;
  assign expect_available = (open_ids > tally_t'(NUM_PORTS)) ? tally_t'(NUM_PORTS) : open_ids;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_out     <= '0;
      out_count  <= '0;
      resv_ids   <= '0;
      owed_ids   <= '0;
      resv_slots <= '0;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        held[p] <= '0;
      end
    end else begin
      tally_t ids;
      tally_t slots_next;
      tally_t owed;

      if (replica_go) begin
        id_out[out_id] <= 1'b1;
      end
      if (return_valid) begin
        id_out[return_id] <= 1'b0;
      end
      out_count <= out_count + tally_t'(replica_go) - tally_t'(return_valid);

      ids = resv_ids - tally_t'(replica_go);
      slots_next = resv_slots;
      owed = owed_ids - tally_t'(replica_go);
      if (reserve_valid) begin
        ids = ids + tally_t'(reserve_count);
        slots_next = slots_next + 1;
      end
      if (cancel_valid) begin
        ids = ids - tally_t'(cancel_count);
        slots_next = slots_next - 1;
      end
      if (in_mcast) begin
        slots_next = slots_next - 1;
        owed = owed + in_replicas;
      end
      resv_ids   <= ids;
      resv_slots <= slots_next;
      owed_ids   <= owed;

      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        held[p] <= held[p] + tally_t'(in_mcast && in_app_mask[p])
            - tally_t'(replica_go && out_port == port_t'(p));
      end
    end
  end

  // Pass-through, in the same cycle and ahead of any replica
  a_known :
  assert property (!$isunknown({out_link_valid, out_app_valid, available, slots, repl_idle}));
  a_link_through :
  assert property (out_link_valid == in_link_valid);
  a_link_fields :
  assert property (in_link_valid |-> out_link_cell == in_link_cell
      && out_link_next == in_link_next);
  a_unicast_through :
  assert property (in_unicast |-> out_app_valid && out_app_queue == in_app_queue
      && out_app_node == in_app_node && out_app_desc == in_app_desc);
  a_unicast_first :
  assert property (in_unicast |-> !replica_go);
  a_spare_cycle_used :
  assert property (!in_unicast && !side_empty && id_valid |-> replica_go && out_app_valid);
  a_out_single :
  assert property (out_app_valid |-> out_app_mask == '0);
  a_out_only :
  assert property (out_app_valid |-> in_unicast || replica_go);

  // Appends from admission
  a_unicast_form :
  assert property (in_unicast |-> !in_app_desc.mcast);
  a_mcast_form :
  assert property (in_mcast |-> in_app_desc.mcast && in_replicas >= 2
      && tally_t'(in_app_desc.rcount_m1) == in_replicas - 1);
  a_side_no_overflow :
  assert property (in_mcast |-> !side_full);

  // Replica appends
  a_replica_form :
  assert property (replica_go |-> out_app_node[NODE_W-1] && out_app_desc.mcast
      && out_app_node < node_t'(NUM_NODES));
  a_replica_owed :
  assert property (replica_go |-> owed_ids > 0);
  a_id_fresh :
  assert property (replica_go |-> !id_out[out_id]);
  a_return_held :
  assert property (return_valid |-> id_out[return_id]);
  a_ids_conserved :
  assert property (tally_t'(id_free_count) + out_count == tally_t'(NUM_REPLICAS));

  // Reservations
  a_reserve_fits :
  assert property (reserve_valid |-> reserve_count >= REPLICA_COUNT_W'(2'd2)
      && reserve_count <= REPLICA_COUNT_W'(NUM_PORTS) && reserve_count <= available
      && slots != '0);
  a_push_reserved :
  assert property (in_mcast |-> resv_slots > 0 && in_replicas <= unspent);
  a_cancel_reserved :
  assert property (cancel_valid |-> resv_slots > tally_t'(in_mcast)
      && tally_t'(cancel_count) + in_spent <= unspent);
  a_reserved_held :
  assert property (resv_ids >= owed_ids && owed_ids >= 0 && resv_slots >= 0);
  a_available_exact :
  assert property (tally_t'(available) == expect_available);
  a_slots_exact :
  assert property (tally_t'(slots) == tally_t'(SIDE_DEPTH) - tally_t'(side_count) - resv_slots);

  // Drained status: a port is reported busy from the cycle after its
  // replica arrives until the cycle after its replica is appended
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_busy :
    assert property (held[p] > 0 || (in_mcast && in_app_mask[p]) |=> !repl_idle[p]);
    a_idle :
    assert property (held[p] == 0 && !(in_mcast && in_app_mask[p]) |=> repl_idle[p]);
  end

endmodule
