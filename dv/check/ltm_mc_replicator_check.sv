// Checker bound into ltm_mc_replicator: pass-through, replica order and the side FIFO
// against a shadow copy
module ltm_mc_replicator_check
  import ltm_pkg::*;
#(
    parameter  int unsigned LANE         = 0,
    parameter  int unsigned SIDE_DEPTH   = 4096,
    parameter  int unsigned STAGE_DEPTH  = 3,
    localparam int unsigned SIDE_ADDR_W  = $clog2(SIDE_DEPTH),
    localparam int unsigned SIDE_COUNT_W = $clog2(SIDE_DEPTH + 1),
    localparam int unsigned ID_COUNT_W   = $clog2(NUM_REPLICAS + 1)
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
    input logic   [NUM_PORTS-1:0] in_app_marks,

    // Link path to the queue link manager
    input logic                   out_link_valid,
    input cell_t                  out_link_cell,
    input cell_t                  out_link_next,
    input logic                   out_app_valid,
    input queue_t                 out_app_queue,
    input node_t                  out_app_node,
    input desc_t                  out_app_desc,
    input logic   [NUM_PORTS-1:0] out_app_mask,
    input logic   [NUM_PORTS-1:0] out_app_marks,

    // Side FIFO: show-ahead stage and RAM
    input logic                    side_empty,
    input logic                    side_pop,
    input logic                    side_bypass,
    input logic [             1:0] stage_count,
    input logic                    read_pending,
    input logic [SIDE_COUNT_W-1:0] ram_count,
    input logic                    ram_read,
    input logic                    ram_write,
    input logic [ SIDE_ADDR_W-1:0] read_addr,
    input logic [ SIDE_ADDR_W-1:0] write_addr,

    // Ids and idle report
    input logic                     id_valid,
    input replica_t                 id_offer,
    input logic                     id_take,
    input logic                     id_need,
    input logic                     replica_go,
    input logic     [NUM_PORTS-1:0] repl_idle
);
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Wide enough for any sum below, so a broken contract cannot wrap
  typedef logic signed [ID_COUNT_W+2:0] tally_t;

  typedef struct packed {
    logic [CLASS_W-1:0]   tc;
    logic [NUM_PORTS-1:0] mask;
    logic [NUM_PORTS-1:0] marks;
    desc_t                desc;
  } packet_t;

  logic                      in_unicast;
  logic                      in_mcast;
  logic    [  REPLICA_W-1:0] out_id;
  port_t                     out_port;
  tally_t                    in_replicas;

  // Scoreboard: ids owed to packets already in the side FIFO
  tally_t                    owed_ids;
  tally_t                    held          [ NUM_PORTS];

  // Shadow side FIFO in push order, and the replicas of its head already appended
  packet_t                   shadow        [SIDE_DEPTH];
  logic    [SIDE_ADDR_W-1:0] shadow_first;
  logic    [SIDE_ADDR_W-1:0] shadow_last;
  tally_t                    shadow_count;
  logic    [  NUM_PORTS-1:0] shadow_done;
  packet_t                   expect_packet;
  logic    [  NUM_PORTS-1:0] expect_left;
  port_t                     expect_port;
  logic    [  NUM_PORTS-1:0] expect_pick;
  logic                      expect_final;

  assign in_unicast    = in_app_valid && (in_app_mask == '0);
  assign in_mcast      = in_app_valid && (in_app_mask != '0);
  assign out_id        = out_app_node[REPLICA_W-1:0];
  assign out_port      = port_of_queue(out_app_queue);
  assign in_replicas   = tally_t'($countones(in_app_mask));

  // Next replica of the shadow head
  assign expect_packet = shadow[shadow_first];
  assign expect_left   = expect_packet.mask & ~shadow_done;

  always_comb begin
    expect_port = '0;
    expect_pick = '0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      if (expect_left[p]) begin
        expect_port    = port_t'(p);
        expect_pick    = '0;
        expect_pick[p] = 1'b1;
      end
    end
  end

  assign expect_final = $countones(expect_left) == 1;

  always_ff @(posedge clk) begin
    if (in_mcast) begin
      shadow[shadow_last] <= '{
          tc: in_app_queue[CLASS_W-1:0],
          mask: in_app_mask,
          marks: in_app_marks,
          desc: in_app_desc
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_ids     <= '0;
      shadow_first <= '0;
      shadow_last  <= '0;
      shadow_count <= '0;
      shadow_done  <= '0;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        held[p] <= '0;
      end
    end else begin
      tally_t owed;
      logic   shift;

      owed = owed_ids - tally_t'(replica_go);
      if (in_mcast) begin
        owed = owed + in_replicas;
      end
      owed_ids <= owed;

      shift = replica_go && shadow_count > 0 && expect_final;
      if (replica_go && shadow_count > 0) begin
        shadow_done <= shift ? '0 : shadow_done | expect_pick;
      end
      shadow_first <= shadow_first + SIDE_ADDR_W'(shift);
      shadow_last  <= shadow_last + SIDE_ADDR_W'(in_mcast);
      shadow_count <= shadow_count + tally_t'(in_mcast) - tally_t'(shift);

      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        held[p] <= held[p] + tally_t'(in_mcast && in_app_mask[p])
            - tally_t'(replica_go && out_port == port_t'(p));
      end
    end
  end

  // Replicas of each head cell owed by packets in the side FIFO. Packets may share a
  // head cell here, so each tally adds over them.
  tally_t cell_owed[NUM_CELLS];
  cell_t  in_head;
  cell_t  out_head;

  assign in_head  = in_app_desc.head;
  assign out_head = out_app_desc.head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < NUM_CELLS; c++) begin
        cell_owed[c] <= '0;
      end
    end else begin
      if (in_mcast && replica_go && in_head == out_head) begin
        cell_owed[in_head] <= cell_owed[in_head] + in_replicas - 1;
      end else begin
        if (in_mcast) begin
          cell_owed[in_head] <= cell_owed[in_head] + in_replicas;
        end
        if (replica_go) begin
          cell_owed[out_head] <= cell_owed[out_head] - 1;
        end
      end
    end
  end

  // Pass-through, in the same cycle and ahead of any replica
  a_known :
  assert property (!$isunknown({out_link_valid, out_app_valid, id_take, id_need, repl_idle}));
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

  // Appends from admission, from source ports of this lane only
  a_own_lane :
  assert property (in_app_valid |-> lane_of_port(in_app_desc.src_port) == lane_t'(LANE));
  a_unicast_form :
  assert property (in_unicast |-> !in_app_desc.mcast);
  a_mcast_form :
  assert property (in_mcast |-> in_app_desc.mcast && in_replicas >= 2
      && tally_t'(in_app_desc.rcount_m1) == in_replicas - 1 && in_app_desc.resv_cells == '0);

  // Side FIFO: never pushed when full, which the id rules rule out, packets in push
  // order with every replica once, and the head shown whenever a packet waits
  a_side_no_overflow :
  assert property (in_mcast |-> shadow_count < tally_t'(SIDE_DEPTH));
  a_side_occupancy :
  assert property (shadow_count == tally_t'(stage_count) + tally_t'(read_pending)
      + tally_t'(ram_count));
  a_head_shown :
  assert property (side_empty == (shadow_count == 0));
  // Each replica carries its own mark in the descriptor
  desc_t expect_desc;

  always_comb begin
    expect_desc = expect_packet.desc;
    expect_desc.ce = expect_packet.marks[expect_port];
  end

  a_replica_order :
  assert property (replica_go |-> shadow_count > 0
      && out_app_queue == {expect_port, expect_packet.tc} && out_app_desc == expect_desc);

  a_marks_of_replicas :
  assert property (in_app_valid |-> (in_app_marks & ~in_app_mask) == '0
      && (!in_mcast || !in_app_desc.ce));

  a_out_no_marks :
  assert property (out_app_valid |-> out_app_marks == '0);
  a_pop_at_last :
  assert property (replica_go |-> side_pop == expect_final);
  a_stage_bound :
  assert property (3'(stage_count) + 3'(read_pending) <= 3'(STAGE_DEPTH));
  a_ram_read_filled :
  assert property (ram_read |-> ram_count != '0);
  a_ram_no_collision :
  assert property (ram_read && ram_write |-> read_addr != write_addr);
  a_bypass_in_order :
  assert property (side_bypass |-> ram_count == '0 && !ram_write);

  // Replica appends
  a_replica_form :
  assert property (replica_go |-> out_app_node == node_t'(REPLICA_BASE) + node_t'(out_id)
      && out_app_desc.mcast);
  a_replica_count :
  assert property (replica_go |-> tally_t'(out_app_desc.rcount_m1) + 1 == tally_t'($countones(
      expect_packet.mask
  )));
  a_cell_owed :
  assert property (replica_go |-> cell_owed[out_head] > 0);
  a_replica_owed :
  assert property (replica_go |-> owed_ids > 0);
  a_owed_positive :
  assert property (owed_ids >= 0);

  // Ids: taken only when offered, and asked for while a packet waits
  a_take_offered :
  assert property (id_take |-> id_valid);
  a_take_is_append :
  assert property (id_take == replica_go);
  a_node_of_id :
  assert property (replica_go |-> out_id == id_offer);
  a_need_waiting :
  assert property (id_need == !side_empty);

  // Drained status: a port is reported busy from the cycle after its
  // replica arrives until the cycle after its replica is appended
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_busy :
    assert property (held[p] > 0 || (in_mcast && in_app_mask[p]) |=> !repl_idle[p]);
    a_idle :
    assert property (held[p] == 0 && !(in_mcast && in_app_mask[p]) |=> repl_idle[p]);
  end

endmodule
