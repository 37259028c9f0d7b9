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

  // The ordering shadow FIFOs hold eight packets, which keeps the pairwise uniqueness
  // checks small. No run of 8 cycles or fewer appends more, and node ids still range
  // over all NUM_NODES.
`ifdef PROVE_ORDERING
  localparam int unsigned QUEUED_LIMIT = 8;
`else
  localparam int unsigned QUEUED_LIMIT = NUM_NODES;
`endif

  // Queues 0, 1, 8 and 9: classes 0 and 1 of ports 0 and 1
  function automatic queue_t queue_of(input logic port_bit, input logic class_bit);
    return {2'b00, port_bit, 2'b00, class_bit};
  endfunction

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  ltm_link_if link[LANES] ();
  ltm_queue_if queue ();
  ltm_cell_link_if cell_link ();
  ltm_port_if port ();
  ltm_age_if age ();
  ltm_cfg_if cfg ();

  ltm_queue_link u_queue_link (
      .clk      (clk),
      .rst_n    (rst_n),
      .link     (link),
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

  assign link[0].link_valid = 1'b0;
  assign link[0].link_cell = '0;
  assign link[0].link_next = '0;
  assign link[0].link_halves = '1;
  assign link[0].app_valid = app_valid;
  assign link[0].app_queue = app_queue;
  assign link[0].app_node = app_node;
  assign link[0].app_desc = app_desc;
  assign link[0].app_mask = '0;
  assign queue.pop_valid = pop_valid;
  assign queue.pop_queue = pop_queue;
  assign queue.pop_tier = pop_tier;
  assign cell_link.rd_valid = 1'b0;
  assign cell_link.rd_cell = '0;
  assign cell_link.rd_lane = '0;
  assign cfg.stat_queue = '0;

  // Nodes in some queue, from their append to their popped answer
  logic   [NUM_NODES-1:0] queued;
  tally_t [USED_QUEUES-1:0] occupancy;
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

  // Interface rules: unique node ids, at most QUEUED_LIMIT packets in the queues, pops of a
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
        assume (occupancy_total < tally_t'(QUEUED_LIMIT));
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
      first_desc  <= link[0].app_desc;
    end else if (watch_pop && first_ahead != '0) begin
      first_ahead <= first_ahead - 1'b1;
    end
  end

  // Shadow FIFO of each queue, head first
  node_t  [USED_QUEUES-1:0][QUEUED_LIMIT-1:0] entry;
  logic   [            1:0]                   app_index;
  logic   [            1:0]                   pop_index;
  logic   [            1:0]                   watch_index;
  tally_t                                     app_slot;
  node_t                                      turn_node;

  assign app_index = {app_port, app_class};
  assign pop_index = {pop_port, pop_class};
  assign watch_index = {watch_port, watch_class};
  assign app_slot = occupancy[app_index] - tally_t'(pop_valid && pop_index == app_index);

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < USED_QUEUES; index++) begin
      for (int unsigned slot = 0; slot < QUEUED_LIMIT; slot++) begin
        if (pop_valid && pop_index == 2'(index) && slot + 1 < QUEUED_LIMIT) begin
          entry[index][slot] <= entry[index][slot+1];
        end
        if (app_valid && app_index == 2'(index) && app_slot == tally_t'(slot)) begin
          entry[index][slot] <= app_node;
        end
      end
    end

    if (pop_valid) begin
      turn_node <= entry[pop_index][0];
    end
  end

`ifdef PROVE_ORDERING
  // A packet leaves its queue exactly at its turn, with its descriptor, and never
  // ahead of a packet appended before it
  always_comb begin
    if (rst_n && queue.done_valid) begin
      a_popped_turn : assert (queue.done_node == turn_node);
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

`ifdef PROVE_STATE
  // Pops still ahead of the second watched packet
  tally_t second_ahead;
  logic   expect_second;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_second <= 1'b0;
    end else begin
      expect_second <= watch_pop && second_in && second_ahead == '0;
    end

    if (second_app) begin
      second_ahead <= watch_occupancy - tally_t'(watch_pop);
    end else if (watch_pop && second_ahead != '0) begin
      second_ahead <= second_ahead - 1'b1;
    end
  end

  // Internal state against the shadow FIFOs: the queue table, the refill and link-write
  // pipelines and the link RAM words of queued packets
  localparam int unsigned DESC_W = $bits(desc_t);

  node_t [NUM_NODES-1:0] link_node;
  desc_t [NUM_NODES-1:0] link_desc;
  logic  [          1:0] table_index;

  for (genvar node = 0; node < NUM_NODES; node++) begin : g_link_word
    assign link_node[node] = u_queue_link.g_lane[0].g_plain.u_packet_link.g_flops.mem[node][DESC_W+:NODE_W];
    assign link_desc[node] = u_queue_link.g_lane[0].g_plain.u_packet_link.g_flops.mem[node][DESC_W-1:0];
  end

  // Queue of the append that moves into the table, and so of the link write behind it
  always_ff @(posedge clk) begin
    table_index <= {u_queue_link.g_lane[0].app_queue[3], u_queue_link.g_lane[0].app_queue[0]};
  end

  function automatic logic used_queue(input queue_t queue_id);
    return queue_id[QUEUE_W-1:4] == '0 && queue_id[2:1] == '0;
  endfunction

  always_comb begin
    if (rst_n) begin
      a_done_pipe : assert (queue.done_valid == last_pop);
      a_total : assert (occupancy_total <= tally_t'(QUEUED_LIMIT));
      if (last_pop) begin
        a_done_queue : assert (queue.done_queue == last_pop_queue);
        a_turn_queued : assert (turn_node < node_t'(NUM_NODES) && queued[turn_node]);
      end
      if (u_queue_link.g_lane[0].app_valid) begin
        a_staged_used : assert (used_queue(u_queue_link.g_lane[0].app_queue));
      end
      if (u_queue_link.g_lane[0].read_valid) begin
        a_read_pipe : assert (last_pop && last_pop_queue == u_queue_link.g_lane[0].read_queue);
        a_read_used : assert (used_queue(u_queue_link.g_lane[0].read_queue));
      end
      if (u_queue_link.g_lane[0].fill_valid) begin
        a_fill_gap : assert (!(last_pop && last_pop_queue == u_queue_link.g_lane[0].fill_queue));
        a_fill_used : assert (used_queue(u_queue_link.g_lane[0].fill_queue));
      end
      if (expect_first) begin
        a_expect_first : assert (queue.done_valid && turn_node == first_node && first_in
            && last_pop_queue == watch_queue);
      end
      if (expect_second) begin
        a_expect_second : assert (queue.done_valid && turn_node == second_node && second_in
            && !first_in && last_pop_queue == watch_queue);
      end
      if (first_in && !expect_first) begin
        a_first_place : assert (first_ahead < watch_occupancy
            && entry[watch_index][first_ahead] == first_node);
      end
      if (second_in && !expect_second) begin
        a_second_place : assert (second_ahead < watch_occupancy
            && entry[watch_index][second_ahead] == second_node);
      end
      if (first_in && second_in && !expect_first && !expect_second) begin
        a_second_behind : assert (first_ahead < second_ahead);
      end
    end
  end

  // Every queued node sits in one shadow slot, or is the pop being answered
  for (genvar slot = 0; slot < USED_QUEUES * QUEUED_LIMIT; slot++) begin : g_unique
    localparam int unsigned INDEX = slot / QUEUED_LIMIT;
    localparam int unsigned PLACE = slot % QUEUED_LIMIT;

    logic valid;

    assign valid = tally_t'(PLACE) < occupancy[INDEX];

    always_comb begin
      if (rst_n && valid && queue.done_valid) begin
        a_turn_unique : assert (entry[INDEX][PLACE] != turn_node);
      end
    end

    for (genvar other = slot + 1; other < USED_QUEUES * QUEUED_LIMIT; other++) begin : g_other
      always_comb begin
        if (rst_n && valid && tally_t'(other % QUEUED_LIMIT) < occupancy[other/QUEUED_LIMIT]) begin
          a_unique : assert (entry[INDEX][PLACE] != entry[other/QUEUED_LIMIT][other%QUEUED_LIMIT]);
        end
      end
    end
  end

  for (genvar index = 0; index < USED_QUEUES; index++) begin : g_table
    localparam queue_t Q = queue_of(index[1], index[0]);

    logic   staged;
    logic   reading;
    logic   filling;
    logic   writing;
    tally_t table_count;

    assign staged = u_queue_link.g_lane[0].app_valid && u_queue_link.g_lane[0].app_queue == Q;
    assign reading = u_queue_link.g_lane[0].read_valid && u_queue_link.g_lane[0].read_queue == Q;
    assign filling = u_queue_link.g_lane[0].fill_valid && u_queue_link.g_lane[0].fill_queue == Q;
    assign writing = u_queue_link.g_lane[0].write_valid && table_index == 2'(index);
    assign table_count = tally_t'(u_queue_link.g_lane[0].count[Q]);

    always_comb begin
      if (rst_n) begin
        a_table_count : assert (table_count + tally_t'(staged) == occupancy[index]);
        if (staged) begin
          a_staged : assert (u_queue_link.g_lane[0].app_packet.node == entry[index][table_count]);
        end
        if (table_count != '0) begin
          a_head : assert (u_queue_link.g_lane[0].head[Q].node == entry[index][0]);
          a_tail : assert (u_queue_link.g_lane[0].tail[Q] == entry[index][table_count-1]);
        end
        if (table_count >= tally_t'(2) && !reading && !filling) begin
          a_second : assert (u_queue_link.g_lane[0].second[Q].node == entry[index][1]);
        end
        if (reading || filling) begin
          a_refill_count : assert (table_count >= tally_t'(2));
          a_refill_once : assert (!(reading && filling));
        end
        if (reading) begin
          a_read_node : assert (u_queue_link.g_lane[0].read_node == entry[index][0]);
        end
        if (filling) begin
          a_fill_node : assert (u_queue_link.g_lane[0].fill_packet.node == entry[index][1]);
        end
        if (writing) begin
          a_write : assert (table_count >= tally_t'(3)
              && u_queue_link.g_lane[0].write_node == entry[index][table_count-2]
              && u_queue_link.g_lane[0].write_packet.node == entry[index][table_count-1]);
        end
      end
    end

    for (genvar slot = 0; slot < QUEUED_LIMIT; slot++) begin : g_slot
      node_t node;
      logic  watched;
      logic  linked;

      assign node = entry[index][slot];
      assign watched = first_in && !expect_first && node == first_node;
      assign linked = slot + 1 < QUEUED_LIMIT && tally_t'(slot + 1) < table_count
          && (slot != 0 || reading) && !(writing && tally_t'(slot + 2) == table_count);

      always_comb begin
        if (rst_n && tally_t'(slot) < occupancy[index]) begin
          a_slot_node : assert (node < node_t'(NUM_NODES) && queued[node]);
        end
        if (rst_n && linked) begin
          a_link : assert (link_node[node] == entry[index][(slot+1)%QUEUED_LIMIT]);
        end
      end

      // Descriptor of the watched first packet wherever it sits
      always_comb begin
        if (rst_n && watched && tally_t'(slot) < occupancy[index]) begin
          if (tally_t'(slot) == table_count) begin
            a_staged_desc : assert (u_queue_link.g_lane[0].app_packet.desc == first_desc);
          end
          if (slot == 0 && table_count != '0) begin
            a_head_desc : assert (u_queue_link.g_lane[0].head[Q].desc == first_desc);
          end
          if (slot == 1 && table_count >= tally_t'(2) && !reading && !filling) begin
            a_second_desc : assert (u_queue_link.g_lane[0].second[Q].desc == first_desc);
          end
          if (slot == 1 && filling) begin
            a_fill_desc : assert (u_queue_link.g_lane[0].fill_packet.desc == first_desc);
          end
          if (writing && tally_t'(slot + 1) == table_count) begin
            a_write_desc : assert (u_queue_link.g_lane[0].write_packet.desc == first_desc);
          end
        end
      end

      if (slot > 0) begin : g_pred
        always_comb begin
          if (rst_n && watched && tally_t'(slot) < table_count && (slot != 1 || reading)
              && !(writing && tally_t'(slot + 1) == table_count)) begin
            a_link_desc : assert (link_desc[entry[index][slot-1]] == first_desc);
          end
        end
      end
    end
  end
`endif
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
        a_count_range : assert (u_queue_link.g_lane[0].count[Q] <= NUM_NODES);
        a_count : assert (tally_t'(u_queue_link.g_lane[0].count[Q])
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
      c_pop_meets_append : cover (watch_pop && u_queue_link.g_lane[0].count[watch_queue] == 1
          && queue.app_valid && queue.app_queue == watch_queue && second_in);
    end
  end
`endif

endmodule
