// Order and occupancy of the queues of ltm_queue_link, checked on two watched nodes
module ltm_queue_order_check
  import ltm_pkg::*;
#(
    parameter int unsigned HALF    = 0,
    parameter int unsigned COUNT_W = 15,
    parameter int unsigned LOCAL_W = 6
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic   [     LANES-1:0] link_app_valid,
    input queue_t [     LANES-1:0] link_app_queue,
    input node_t  [     LANES-1:0] link_app_node,
    input desc_t  [     LANES-1:0] link_app_desc,
    input logic                    pop_valid,
    input queue_t                  pop_queue,
    input logic                    done_valid,
    input queue_t                  done_queue,
    input node_t                   done_node,
    input desc_t                   done_desc,
    // The sub-queue lanes exist in the two-lane build only
    /* verilator lint_off UNUSEDSIGNAL */
    input lane_t                   done_lane,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   [     LANES-1:0] app_valid,
    input queue_t [     LANES-1:0] app_queue,
    input logic   [NUM_QUEUES-1:0] empty,
    input logic   [   COUNT_W-1:0] count         [LANES][HALF_QUEUES]
);

  localparam int unsigned TALLY_W = COUNT_W + 2;

  typedef logic [TALLY_W-1:0] tally_t;
  typedef logic [LOCAL_W-1:0] local_t;

  function automatic local_t local_of(input queue_t queue_id);
    if (HALVES > 1) begin
      return local_t'({queue_id[QUEUE_W-1:CLASS_W+1], queue_id[CLASS_W-1:0]});
    end
    return local_t'(queue_id);
  endfunction

  function automatic tally_t appends_to(input queue_t queue_id);
    tally_t appends;
    appends = '0;
    for (int unsigned l = 0; l < LANES; l++) begin
      appends += tally_t'(link_app_valid[l] && link_app_queue[l] == queue_id);
    end
    return appends;
  endfunction

  // Packets per queue, counted at the append and at the pop
  tally_t occupancy[NUM_QUEUES];

  always_ff @(posedge clk) begin
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      if (!rst_n) begin
        occupancy[q] <= '0;
      end else begin
        occupancy[q] <= occupancy[q] + appends_to(queue_t'(q)) -
            tally_t'(pop_valid && pop_queue == queue_t'(q));
      end
    end
  end

  // Two watched nodes, drawn at reset: the first in its queue with the pops still ahead
  // of it, and the second appended behind it
  node_t  first_node;
  node_t  second_node;
  queue_t watch_queue;
  logic   first_in;
  logic   second_in;
  tally_t first_ahead;
  desc_t  first_desc;
  logic   expect_first;
  logic   first_app;
  logic   second_app;
  logic   watch_pop;
  queue_t first_queue;
  desc_t  first_app_desc;
  tally_t first_pair;
  lane_t  first_app_lane;
  /* verilator lint_off UNUSEDSIGNAL */
  lane_t  first_lane;
  /* verilator lint_on UNUSEDSIGNAL */

  // The watched appends of this cycle. A lane-1 append has lane 0's append to the same
  // queue in that cycle ahead of it.
  always_comb begin
    first_app = 1'b0;
    second_app = 1'b0;
    first_queue = link_app_queue[0];
    first_app_desc = link_app_desc[0];
    first_pair = '0;
    first_app_lane = '0;
    for (int unsigned l = 0; l < LANES; l++) begin
      if (link_app_valid[l] && link_app_node[l] == first_node && !first_in && !second_in) begin
        first_app = 1'b1;
        first_queue = link_app_queue[l];
        first_app_desc = link_app_desc[l];
        first_app_lane = lane_t'(l);
        first_pair = tally_t'(l > 0 && link_app_valid[0] && link_app_queue[0] == link_app_queue[l]);
      end
      // Lane 1 can append the second node in the cycle lane 0 appends the first
      if (link_app_valid[l] && link_app_node[l] == second_node
          && ((first_in && link_app_queue[l] == watch_queue)
              || (l > 0 && first_app && first_app_lane == '0 && link_app_queue[l] == first_queue))) begin
        second_app = 1'b1;
      end
    end
  end

  assign watch_pop = pop_valid && pop_queue == watch_queue && first_in;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_node   <= node_t'($urandom_range(NUM_NODES - 1));
      second_node  <= node_t'($urandom_range(NUM_NODES - 1));
      first_in     <= 1'b0;
      second_in    <= 1'b0;
      expect_first <= 1'b0;
    end else begin
      if (first_app) begin
        first_in <= 1'b1;
      end else if (done_valid && done_node == first_node) begin
        first_in <= 1'b0;
      end

      if (second_app) begin
        second_in <= 1'b1;
      end else if (done_valid && done_node == second_node) begin
        second_in <= 1'b0;
      end

      expect_first <= watch_pop && first_ahead == '0;
    end

    if (first_app) begin
      watch_queue <= first_queue;
      first_ahead <= occupancy[first_queue] - tally_t'(pop_valid && pop_queue == first_queue)
          + first_pair;
      first_desc <= first_app_desc;
      first_lane <= first_app_lane;
    end else if (watch_pop && first_ahead != '0) begin
      first_ahead <= first_ahead - 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // A packet leaves its queue exactly at its turn, with its descriptor, and never ahead
  // of a packet appended before it
  a_first_turn :
  assert property (done_valid |-> (done_node == first_node && first_in) == expect_first);
  a_first_queue :
  assert property (done_valid && expect_first |-> done_queue == watch_queue);
  a_first_desc :
  assert property (done_valid && expect_first |-> done_desc == first_desc);
  a_second_after :
  assert property (done_valid && done_node == second_node && second_in |-> !first_in);

  // It comes back from the sub-queue of the lane that appended it, which is the cell link
  // RAM its walker reads
  if (LANES > 1) begin : g_lanes
    a_first_lane :
    assert property (done_valid && expect_first |-> done_lane == first_lane);
  end

  // Each queue's packet count, summed over its sub-queues, is what the shadow sees in it
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_occupancy
    tally_t held;

    always_comb begin
      held = '0;
      if (HALVES == 1 || half_of_queue(queue_t'(q)) == half_t'(HALF)) begin
        for (int unsigned l = 0; l < LANES; l++) begin
          held += tally_t'(count[l][local_of(queue_t'(q))]) +
              tally_t'(app_valid[l] && app_queue[l] == queue_t'(q));
        end
      end
    end

    a_count :
    assert property (held == occupancy[q]);
    a_empty :
    assert property (empty[q] == (occupancy[q] == '0));
  end

endmodule
