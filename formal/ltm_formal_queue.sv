// Proof harness of the queue link manager: order, occupancy and pops of four queues
module ltm_formal_queue
  import ltm_pkg::*;
(
    input logic clk,

    // Symbolic packets, held constant
    input node_t  first_node,
    input node_t  second_node,
    input logic   watch_port,
    input logic   watch_class,

    // Appends
    input logic   app_valid,
    input logic   app_port,
    input logic   app_class,
    input node_t  app_node,
    input desc_t  app_desc,

    // Pops
    input logic   pop_valid,
    input logic   pop_port,
    input logic   pop_class,
    input tier_e  pop_tier
);

  localparam int unsigned USED_QUEUES = 4;
  localparam int unsigned OCC_TALLY_W = $clog2(NUM_NODES + 1) + 2;

  typedef logic [OCC_TALLY_W-1:0] tally_t;

  // Queues 0, 1, 8 and 9: classes 0 and 1 of ports 0 and 1
  function automatic queue_t queue_of(input logic port_bit, input logic class_bit);
    return {2'b00, port_bit, 2'b00, class_bit};
  endfunction

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  ltm_link_if link ();
  ltm_queue_if queue ();
  ltm_cell_link_if cell_link ();
  ltm_port_if port ();
  ltm_age_if age ();
  ltm_cfg_if cfg ();

  ltm_queue_link u_queue_link (
      .clk      (clk),
      .rst_n    (rst_n),
      .link     (link.dst),
      .queue    (queue.qlink),
      .cell_link(cell_link.qlink),
      .port     (port.qlink),
      .age      (age.qlink),
      .cfg      (cfg.qlink)
  );

  queue_t watch_queue;
  queue_t app_queue;
  queue_t pop_queue;

  assign watch_queue = queue_of(watch_port, watch_class);
  assign app_queue = queue_of(app_port, app_class);
  assign pop_queue = queue_of(pop_port, pop_class);

  assign link.link_valid = 1'b0;
  assign link.link_cell = '0;
  assign link.link_next = '0;
  assign link.app_valid = app_valid;
  assign link.app_queue = app_queue;
  assign link.app_node = app_node;
  assign link.app_desc = app_desc;
  assign link.app_mask = '0;
  assign queue.pop_valid = pop_valid;
  assign queue.pop_queue = pop_queue;
  assign queue.pop_tier = pop_tier;
  assign cell_link.rd_valid = 1'b0;
  assign cell_link.rd_cell = '0;
  assign cfg.stat_queue = '0;

  // Nodes in some queue, from their append to their popped answer
  logic   [NUM_NODES-1:0] queued;
  tally_t                 occupancy   [USED_QUEUES];
  node_t                  first_held;
  node_t                  second_held;
  logic   [          1:0] watch_held;
  logic                   last_pop;
  queue_t                 last_pop_queue;

  always_ff @(posedge clk) begin
    first_held  <= first_node;
    second_held <= second_node;
    watch_held  <= {watch_port, watch_class};
  end

  tally_t occupancy_total;

  always_comb begin
    occupancy_total = '0;
    for (int unsigned index = 0; index < USED_QUEUES; index++) begin
      occupancy_total = occupancy_total + occupancy[index];
    end
  end

  // Interface rules: unique node ids, at most NUM_NODES packets in the queues, pops of a
  // queue that holds a packet, two cycles apart
  always_comb begin
    if (rst_n) begin
      assume (first_node == first_held && second_node == second_held);
      assume ({watch_port, watch_class} == watch_held);
      assume (first_node != second_node);
      assume (first_node < node_t'(NUM_NODES) && second_node < node_t'(NUM_NODES));
      if (app_valid) begin
        assume (app_node < node_t'(NUM_NODES));
        assume (!queued[app_node]);
        assume (occupancy_total < tally_t'(NUM_NODES));
      end
      if (pop_valid) begin
        assume (!queue.empty[pop_queue]);
        assume (!(last_pop && last_pop_queue == pop_queue));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued   <= '0;
      last_pop <= 1'b0;
      for (int unsigned index = 0; index < USED_QUEUES; index++) begin
        occupancy[index] <= '0;
      end
    end else begin
      for (int unsigned node = 0; node < NUM_NODES; node++) begin
        if (app_valid && app_node == node_t'(node)) begin
          queued[node] <= 1'b1;
        end else if (queue.done_valid && queue.done_node == node_t'(node)) begin
          queued[node] <= 1'b0;
        end
      end
      for (int unsigned index = 0; index < USED_QUEUES; index++) begin
        occupancy[index] <= occupancy[index]
            + tally_t'(app_valid && app_queue == queue_of(index[1], index[0]))
            - tally_t'(pop_valid && pop_queue == queue_of(index[1], index[0]));
      end
      last_pop <= pop_valid;
    end
    last_pop_queue <= pop_queue;
  end

  // Shadow of the two watched packets: each appended to the watched queue, the
  // second while the first is still in it, and the pops still ahead of the first
  logic   first_in;
  logic   second_in;
  tally_t first_ahead;
  desc_t  first_desc;
  logic   expect_first;
  logic   first_app;
  logic   second_app;
  logic   watch_pop;
  tally_t watch_occupancy;

  assign first_app = app_valid && app_node == first_node && app_queue == watch_queue && !second_in;
  assign second_app = app_valid && app_node == second_node && app_queue == watch_queue && first_in;
  assign watch_pop = pop_valid && pop_queue == watch_queue;
  assign watch_occupancy = occupancy[{watch_port, watch_class}];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_in     <= 1'b0;
      second_in    <= 1'b0;
      expect_first <= 1'b0;
    end else begin
      if (first_app) begin
        first_in <= 1'b1;
      end else if (queue.done_valid && queue.done_node == first_node) begin
        first_in <= 1'b0;
      end

      if (second_app) begin
        second_in <= 1'b1;
      end else if (queue.done_valid && queue.done_node == second_node) begin
        second_in <= 1'b0;
      end

      expect_first <= watch_pop && first_in && first_ahead == '0;
    end

    if (first_app) begin
      first_ahead <= watch_occupancy - tally_t'(watch_pop);
      first_desc  <= link.app_desc;
    end else if (watch_pop && first_ahead != '0) begin
      first_ahead <= first_ahead - 1'b1;
    end
  end

`ifdef PROVE_ORDERING
  // A packet leaves its queue exactly at its turn, with its descriptor, and never
  // ahead of a packet appended before it
  always_comb begin
    if (rst_n && queue.done_valid) begin
      a_first_turn : assert ((queue.done_node == first_node && first_in) == expect_first);
      if (expect_first) begin
        a_first_queue : assert (queue.done_queue == watch_queue);
        a_first_desc : assert (queue.done_desc == first_desc);
      end
      if (queue.done_node == second_node && second_in) begin
        a_second_after : assert (!first_in);
      end
      a_popped_queued : assert (queued[queue.done_node]);
    end
  end
`endif

`ifdef PROVE_OCCUPANCY
  // Each queue's packet count is what the shadow sees in it
  always_comb begin
    if (rst_n) begin
      a_total : assert (occupancy_total <= tally_t'(NUM_NODES));
    end
  end

  for (genvar index = 0; index < USED_QUEUES; index++) begin : g_occupancy
    localparam queue_t Q = queue_of(index[1], index[0]);

    always_comb begin
      if (rst_n) begin
        a_count_range : assert (u_queue_link.count[Q] <= NUM_NODES);
        a_count : assert (tally_t'(u_queue_link.count[Q])
            + tally_t'(queue.app_valid && queue.app_queue == Q) == occupancy[index]);
        a_empty : assert (queue.empty[Q] == (occupancy[index] == '0));
      end
    end
  end
`endif

`ifdef COVER
  // The one-packet queue with an append and a pop in one cycle, and the watched packets
  // leaving in turn
  always_comb begin
    if (rst_n) begin
      c_first_left : cover (queue.done_valid && expect_first && second_in);
      c_pop_meets_append : cover (watch_pop && u_queue_link.count[watch_queue] == 1
          && queue.app_valid && queue.app_queue == watch_queue && second_in);
    end
  end
`endif

endmodule
