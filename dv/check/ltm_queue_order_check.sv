// Order and occupancy of the queues of ltm_queue_link, checked on two watched nodes
module ltm_queue_order_check
  import ltm_pkg::*;
#(
    parameter int unsigned COUNT_W = 15
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        link_app_valid,
    input queue_t                      link_app_queue,
    input node_t                       link_app_node,
    input desc_t                       link_app_desc,
    input logic                        pop_valid,
    input queue_t                      pop_queue,
    input logic                        done_valid,
    input queue_t                      done_queue,
    input node_t                       done_node,
    input desc_t                       done_desc,
    input logic                        app_valid,
    input queue_t                      app_queue,
    input logic   [    NUM_QUEUES-1:0] empty,
    input logic   [       COUNT_W-1:0] count     [NUM_QUEUES]
);

  localparam int unsigned TALLY_W = COUNT_W + 2;

  typedef logic [TALLY_W-1:0] tally_t;

  // Packets per queue, counted at the append and at the pop
  tally_t occupancy[NUM_QUEUES];

  always_ff @(posedge clk) begin
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      if (!rst_n) begin
        occupancy[q] <= '0;
      end else begin
        occupancy[q] <= occupancy[q] + tally_t'(link_app_valid && link_app_queue == queue_t'(q))
            - tally_t'(pop_valid && pop_queue == queue_t'(q));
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

  assign first_app = link_app_valid && link_app_node == first_node && !first_in && !second_in;
  assign second_app = link_app_valid && link_app_node == second_node && first_in
      && link_app_queue == watch_queue;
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
      watch_queue <= link_app_queue;
      first_ahead <= occupancy[link_app_queue] - tally_t'(pop_valid && pop_queue == link_app_queue);
      first_desc  <= link_app_desc;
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

  // Each queue's packet count is what the shadow sees in it
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_occupancy
    a_count :
    assert property (tally_t'(count[q]) + tally_t'(app_valid && app_queue == queue_t'(q))
        == occupancy[q]);
    a_empty :
    assert property (empty[q] == (occupancy[q] == '0));
  end

endmodule
