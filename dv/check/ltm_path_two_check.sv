// A cell's way through the two-lane build: allocation on a lane, its packet's queue
// and half, the egress side and back to the free list
// Bound in the two-lane build only, so the one-lane build leaves the module unused
`ifndef LTM_TWO_LANE
`pragma diagnostic ignore="-Wunused-def"
`endif
module ltm_path_two_check
  import ltm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Allocation
    input logic  [LANES-1:0] alloc_valid,
    input logic  [LANES-1:0] alloc_ready,
    input cell_t [LANES-1:0] alloc_cell,

    // Cell links and appends into the queue link managers
    input logic   [LANES-1:0] link_valid,
    input cell_t  [LANES-1:0] link_cell,
    input cell_t  [LANES-1:0] link_next,
    input logic   [LANES-1:0] app_valid,
    input queue_t [LANES-1:0] app_queue,
    input desc_t  [LANES-1:0] app_desc,

    // Egress side of each half, and its releases
    input logic  [NUM_PORTS-1:0]            egr_valid,
    input cell_t [   HALVES-1:0]            egr_cell,
    input logic  [   HALVES-1:0]            egr_sop,
    input logic  [   HALVES-1:0][TAG_W-1:0] egr_tag,
    input logic  [    LANES-1:0]            rel_valid,
    input cell_t [    LANES-1:0]            rel_cell,

    // Cells back into the free list
    input logic  [REL_PORTS-1:0] free_valid,
    input cell_t                 free_cell [REL_PORTS]
);

  typedef logic [31:0] order_t;
  typedef logic [3:0] refs_t;

  // Per cell: held since its allocation, its lane, the head of its packet, and the
  // addresses on the egress side not yet released
  logic                   held      [NUM_CELLS];
  lane_t                  cell_lane [NUM_CELLS];
  cell_t                  cell_head [NUM_CELLS];
  refs_t                  out       [NUM_CELLS];
  half_t                  sent_half [NUM_CELLS];
  logic                   sent_once [NUM_CELLS];

  // Per unicast head cell: its queue and its append number in that queue
  queue_t                 head_queue[NUM_CELLS];
  order_t                 head_order[NUM_CELLS];
  order_t                 appended  [NUM_QUEUES];
  order_t                 last_sop  [NUM_QUEUES];
  logic   [NUM_QUEUES-1:0] sop_seen;

  // Head of the packet in progress on each port, taken at its first cell. A head cell can be
  // freed and appended again in a new packet while later cells of its old packet are still
  // queued, so a later cell is checked against its port's packet, not the head's queue.
  cell_t                  port_head [NUM_PORTS];

  logic  [HALVES-1:0] sent;
  tag_t  [HALVES-1:0] sent_tag;
  logic  [HALVES-1:0] sent_unicast;

  for (genvar h = 0; h < HALVES; h++) begin : g_sent
    always_comb begin
      sent[h] = 1'b0;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (half_of_port(port_t'(p)) == half_t'(h)) begin
          sent[h] |= egr_valid[p];
        end
      end
    end

    assign sent_tag[h] = tag_t'(egr_tag[h]);
    assign sent_unicast[h] = sent[h] && !sent_tag[h].mcast;
  end

  function automatic order_t appends_to(input queue_t queue_id);
    order_t appends;
    appends = '0;
    for (int unsigned l = 0; l < LANES; l++) begin
      appends += order_t'(app_valid[l] && !app_desc[l].mcast && app_queue[l] == queue_id);
    end
    return appends;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sop_seen <= '0;
      for (int unsigned c = 0; c < NUM_CELLS; c++) begin
        held[c]      <= 1'b0;
        sent_once[c] <= 1'b0;
        out[c]       <= '0;
      end
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        appended[q] <= '0;
      end
    end else begin
      for (int unsigned port_index = 0; port_index < REL_PORTS; port_index++) begin
        if (free_valid[port_index]) begin
          held[free_cell[port_index]]      <= 1'b0;
          sent_once[free_cell[port_index]] <= 1'b0;
        end
      end
      for (int unsigned l = 0; l < LANES; l++) begin
        if (alloc_valid[l] && alloc_ready[l]) begin
          held[alloc_cell[l]]      <= 1'b1;
          cell_lane[alloc_cell[l]] <= lane_t'(l);
          cell_head[alloc_cell[l]] <= alloc_cell[l];
        end
      end
      for (int unsigned l = 0; l < LANES; l++) begin
        if (link_valid[l]) begin
          cell_head[link_next[l]] <= cell_head[link_cell[l]];
        end
      end
      for (int unsigned l = 0; l < LANES; l++) begin
        if (app_valid[l] && !app_desc[l].mcast) begin
          head_queue[app_desc[l].head] <= app_queue[l];
          head_order[app_desc[l].head] <= appended[app_queue[l]] + order_t'(l > 0
              && app_valid[0] && !app_desc[0].mcast && app_queue[0] == app_queue[l]);
        end
      end
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        appended[q] <= appended[q] + appends_to(queue_t'(q));
      end
      for (int unsigned c = 0; c < NUM_CELLS; c++) begin
        out[c] <= out[c] + refs_t'(sent[0] && egr_cell[0] == cell_t'(c))
            + refs_t'(sent[HALVES-1] && egr_cell[HALVES-1] == cell_t'(c))
            - refs_t'(rel_valid[0] && rel_cell[0] == cell_t'(c))
            - refs_t'(rel_valid[LANES-1] && rel_cell[LANES-1] == cell_t'(c));
      end
      for (int unsigned h = 0; h < HALVES; h++) begin
        if (sent_unicast[h]) begin
          sent_once[egr_cell[h]] <= 1'b1;
          sent_half[egr_cell[h]] <= half_t'(h);
        end
        if (sent_unicast[h] && egr_sop[h]) begin
          for (int unsigned p = 0; p < NUM_PORTS; p++) begin
            if (egr_valid[p] && half_of_port(port_t'(p)) == half_t'(h)) begin
              port_head[p] <= egr_cell[h];
            end
          end
          sop_seen[head_queue[egr_cell[h]]] <= 1'b1;
          last_sop[head_queue[egr_cell[h]]] <= head_order[egr_cell[h]];
        end
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Handed out only while free, and to one lane at a time
  for (genvar l = 0; l < LANES; l++) begin : g_alloc
    a_alloc_free :
    assert property (alloc_valid[l] && alloc_ready[l] |-> !held[alloc_cell[l]]);
  end

  a_alloc_once :
  assert property (&(alloc_valid & alloc_ready) |-> alloc_cell[0] != alloc_cell[LANES-1]);

  // Sent only while held. A unicast cell is sent once, by the half of its packet's queue,
  // and its packet leaves behind every earlier packet of that queue.
  for (genvar h = 0; h < HALVES; h++) begin : g_send
    a_sent_held :
    assert property (sent[h] |-> held[egr_cell[h]]);
    a_sent_once :
    assert property (sent_unicast[h] |-> !sent_once[egr_cell[h]]);
    a_sent_half :
    assert property (sent_unicast[h] && egr_sop[h]
        |-> half_of_queue(head_queue[egr_cell[h]]) == half_t'(h));
    a_order_kept :
    assert property (sent_unicast[h] && egr_sop[h] && sop_seen[head_queue[egr_cell[h]]]
        |-> head_order[egr_cell[h]] > last_sop[head_queue[egr_cell[h]]]);
  end

  a_sent_once_pair :
  assert property (&sent_unicast |-> egr_cell[0] != egr_cell[HALVES-1]);

  // A later cell belongs to the packet that its port started
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_later
    a_later_of_packet :
    assert property (egr_valid[p] && !sent_tag[half_of_port(port_t'(p))].mcast
        && !egr_sop[half_of_port(port_t'(p))]
        |-> cell_head[egr_cell[half_of_port(port_t'(p))]] == port_head[p]);
  end

  // Freed only while held, and only once every address sent has been released
  for (genvar port_index = 0; port_index < REL_PORTS; port_index++) begin : g_free
    a_freed_held :
    assert property (free_valid[port_index] |-> held[free_cell[port_index]]);
    a_freed_released :
    assert property (free_valid[port_index] |-> out[free_cell[port_index]] == '0);
  end

  // Round trips of unicast cells by lane and half over the whole run, printed at its end
  int unsigned trips    [LANES][HALVES];
  int unsigned trips_now[LANES][HALVES];

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      for (int unsigned h = 0; h < HALVES; h++) begin
        trips_now[l][h] = 0;
      end
    end
    for (int unsigned port_index = 0; port_index < REL_PORTS; port_index++) begin
      if (free_valid[port_index] && sent_once[free_cell[port_index]]) begin
        trips_now[cell_lane[free_cell[port_index]]][sent_half[free_cell[port_index]]] += 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        for (int unsigned h = 0; h < HALVES; h++) begin
          trips[l][h] <= trips[l][h] + trips_now[l][h];
        end
      end
    end
  end

  final begin
    for (int unsigned l = 0; l < LANES; l++) begin
      for (int unsigned h = 0; h < HALVES; h++) begin
        $display("cell path: %0d unicast round trips from lane %0d through half %0d", trips[l][h], l, h);
      end
    end
  end

endmodule
