// Proof harness of a two-lane queue link manager: pop order across sub-queues and stamps
module ltm_formal_queue_two
  import ltm_pkg::*;
#(
    parameter int unsigned HALF = 0
) (
    input logic clk,

    // Symbolic packets and queue, held constant
    input node_t            first_node,
    input node_t            second_node,
    input logic             watch_pair,
    input logic             watch_class,

    // Appends, one per lane, to the queues of both halves
    input logic       [1:0] app_valid,
    input logic [1:0] [1:0] app_port,
    input logic       [1:0] app_class,
    input node_t      [1:0] app_node,
    input desc_t      [1:0] app_desc,

    // Pops of this half
    input logic             pop_valid,
    input logic             pop_pair,
    input logic             pop_class,
    input tier_e            pop_tier
);

  localparam int unsigned USED_QUEUES = 4;
  localparam int unsigned TALLY_W = $clog2(NUM_NODES + 1) + 2;
  localparam int unsigned STAMP_W = NODE_W + 1;

  typedef logic [TALLY_W-1:0] tally_t;
  typedef logic [STAMP_W-1:0] stamp_t;
  typedef logic [$clog2(HALF_QUEUES)-1:0] local_t;

  // Descriptor bits left free: the first cell at the top of the word and the timestamp's
  // low bits at the bottom, next to the stamp. The rest stay zero to keep the proof small.
  localparam desc_t DESC_FREE = '{head: '1, timestamp: TS_W'(4'hf), default: '0};

  // Classes 0 and 1 of ports 0 to 3, four queues in each half. The queues of this half
  // are those of ports {pair, HALF}, index {pair, class}.
  function automatic queue_t queue_of(input logic [1:0] port_bits, input logic class_bit);
    return {1'b0, port_bits, 2'b00, class_bit};
  endfunction

  function automatic queue_t own_queue(input logic pair, input logic class_bit);
    return queue_of({pair, 1'(HALF)}, class_bit);
  endfunction

  function automatic logic in_half(input queue_t queue_id);
    return queue_id[3] == 1'(HALF);
  endfunction

  function automatic logic [1:0] index_of(input queue_t queue_id);
    return {queue_id[4], queue_id[0]};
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

  ltm_queue_link #(
      .HALF(HALF)
  ) u_queue_link (
      .clk      (clk),
      .rst_n    (rst_n),
      .link     (link),
      .queue    (queue.qlink),
      .cell_link(cell_link.qlink),
      .port     (port.qlink),
      .age      (age.qlink),
      .cfg      (cfg.qlink)
  );

  queue_t       app_queue[2];
  logic   [1:0] app_own;
  queue_t       pop_queue;

  for (genvar l = 0; l < LANES; l++) begin : g_link
    assign app_queue[l] = queue_of(app_port[l], app_class[l]);
    assign app_own[l] = app_valid[l] && in_half(app_queue[l]);
    assign link[l].link_valid = 1'b0;
    assign link[l].link_cell = '0;
    assign link[l].link_next = '0;
    assign link[l].link_halves = '1;
    assign link[l].app_valid = app_valid[l];
    assign link[l].app_queue = app_queue[l];
    assign link[l].app_node = app_node[l];
    assign link[l].app_desc = app_desc[l];
    assign link[l].app_mask = '0;
    assign link[l].app_marks = '0;
  end

  assign pop_queue = own_queue(pop_pair, pop_class);
  assign queue.pop_valid = pop_valid;
  assign queue.pop_queue = pop_queue;
  assign queue.pop_tier = pop_tier;
  assign cell_link.rd_valid = 1'b0;
  assign cell_link.rd_cell = '0;
  assign cell_link.rd_lane = '0;
  assign cfg.stat_queue = '0;

  // Packets per queue of this half, counted at the append and at the pop, and the nodes
  // in them with the lane that appended each
  tally_t [USED_QUEUES-1:0] occupancy;
  logic   [  NUM_NODES-1:0] queued;
  lane_t  [  NUM_NODES-1:0] node_lane;
  logic                     last_pop;
  queue_t                   last_pop_queue;

  function automatic tally_t appends_to(input int unsigned index);
    return tally_t'(app_own[0] && index_of(app_queue[0]) == 2'(index))
        + tally_t'(app_own[1] && index_of(app_queue[1]) == 2'(index));
  endfunction

  // Interface rules: node ids unique among queued packets, pops of a queue that holds
  // a packet, two cycles apart
  node_t first_held;
  node_t second_held;
  logic  [1:0] watch_held;

  always_ff @(posedge clk) begin
    first_held  <= first_node;
    second_held <= second_node;
    watch_held  <= {watch_pair, watch_class};
  end

  always_comb begin
    if (rst_n) begin
      assume (first_node == first_held && second_node == second_held);
      assume ({watch_pair, watch_class} == watch_held);
      assume (first_node != second_node);
      assume (first_node < node_t'(NUM_NODES) && second_node < node_t'(NUM_NODES));
      for (int unsigned l = 0; l < LANES; l++) begin
        if (app_valid[l]) begin
          assume (app_node[l] < node_t'(NUM_NODES));
          assume (!queued[app_node[l]]);
          assume ((app_desc[l] & ~DESC_FREE) == '0);
        end
      end
      if (app_valid[0] && app_valid[1]) begin
        assume (app_node[0] != app_node[1]);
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
        if (app_own[0] && app_node[0] == node_t'(node) || app_own[1] && app_node[1] == node_t'(node)) begin
          queued[node] <= 1'b1;
        end else if (queue.done_valid && queue.done_node == node_t'(node)) begin
          queued[node] <= 1'b0;
        end
      end
      for (int unsigned index = 0; index < USED_QUEUES; index++) begin
        occupancy[index] <= occupancy[index] + appends_to(index)
            - tally_t'(pop_valid && index_of(pop_queue) == 2'(index));
      end
      last_pop <= pop_valid;
    end
    for (int unsigned l = 0; l < LANES; l++) begin
      if (app_valid[l]) begin
        node_lane[app_node[l]] <= lane_t'(l);
      end
    end
    last_pop_queue <= pop_queue;
  end

  // Shadow of the two watched packets: each appended to the watched queue, the second
  // behind the first (on lane 1 in the first's cycle, or later), and the pops still
  // ahead of the first. A lane-1 append has lane 0's append to its queue in that
  // cycle ahead of it.
  queue_t       watch_queue;
  logic   [1:0] watch_index;
  logic         watch_pop;
  logic         first_in;
  logic         second_in;
  tally_t       first_ahead;
  desc_t        first_desc;
  lane_t        first_lane;
  logic         expect_first;
  logic   [1:0] first_app_on;
  logic   [1:0] second_app_on;
  logic         first_app;
  logic         second_app;
  tally_t       first_pair;

  assign watch_queue = own_queue(watch_pair, watch_class);
  assign watch_index = {watch_pair, watch_class};
  assign watch_pop = pop_valid && pop_queue == watch_queue;

  for (genvar l = 0; l < LANES; l++) begin : g_watch
    assign first_app_on[l] = app_valid[l] && app_node[l] == first_node
        && app_queue[l] == watch_queue && !second_in && !first_in;
    assign second_app_on[l] = app_valid[l] && app_node[l] == second_node
        && app_queue[l] == watch_queue && (first_in || l == 1 && first_app_on[0]);
  end

  assign first_app = |first_app_on;
  assign second_app = |second_app_on;
  assign first_pair = tally_t'(first_app_on[1] && app_valid[0] && app_queue[0] == watch_queue);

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
      first_ahead <= occupancy[watch_index] - tally_t'(watch_pop) + first_pair;
      first_desc  <= first_app_on[1] ? app_desc[1] : app_desc[0];
      first_lane  <= lane_t'(first_app_on[1]);
    end else if (watch_pop && first_ahead != '0) begin
      first_ahead <= first_ahead - 1'b1;
    end
  end

  // A packet leaves its queue exactly at its turn, with its descriptor and from the
  // sub-queue of the lane that appended it, and never ahead of a packet appended before it
  always_comb begin
    if (rst_n) begin
      if (queue.done_valid) begin
        a_done_queued : assert (queued[queue.done_node]);
        a_done_lane : assert (queue.done_lane == node_lane[queue.done_node]);
        a_done_queue : assert (last_pop && queue.done_queue == last_pop_queue);
        a_first_turn : assert ((queue.done_node == first_node && first_in) == expect_first);
        if (queue.done_node == second_node && second_in) begin
          a_second_after : assert (!first_in);
        end
      end
      if (expect_first) begin
        a_first_queue : assert (queue.done_queue == watch_queue);
        a_first_desc : assert (queue.done_desc == first_desc);
        a_first_lane : assert (queue.done_lane == first_lane);
      end
    end
  end

  // Each queue's packet count over both sub-queues and the staged appends is the shadow's,
  // and the other half's queues read empty
  for (genvar index = 0; index < USED_QUEUES; index++) begin : g_occupancy
    localparam queue_t Q = queue_of({index[1], 1'(HALF)}, index[0]);
    localparam queue_t OTHER = queue_of({index[1], 1'(1 - HALF)}, index[0]);
    localparam local_t LOCAL = {1'b0, index[1], 2'b00, index[0]};

    tally_t held;

    assign held = tally_t'(u_queue_link.lane_count[0][LOCAL])
        + tally_t'(u_queue_link.lane_count[1][LOCAL])
        + tally_t'(queue.app_valid[0] && queue.app_queue[0] == Q)
        + tally_t'(queue.app_valid[1] && queue.app_queue[1] == Q);

    always_comb begin
      if (rst_n) begin
        a_count : assert (held == occupancy[index]);
        a_empty : assert (queue.empty[Q] == (occupancy[index] == '0));
        a_other_empty : assert (queue.empty[OTHER]);
      end
    end
  end

`ifdef COVER
  // Two appends to the watched queue in one cycle, the same with a pop of the queue
  // holding one packet, a lane-1 packet behind a lane-0 packet of its cycle leaving in
  // turn, a pop whose two heads straddle the stamp wrap, and two appends in one cycle
  // whose stamps straddle it
  local_t       watch_local;
  logic   [1:0] staged;
  stamp_t       head_stamp[2];
  tally_t       table_count;
  logic         both_heads;

  assign watch_local = {1'b0, watch_pair, 2'b00, watch_class};

  for (genvar l = 0; l < LANES; l++) begin : g_cover_lane
    assign staged[l] = queue.app_valid[l] && queue.app_queue[l] == watch_queue;
    assign head_stamp[l] = u_queue_link.lane_head_stamp[l][watch_local];
  end

  assign table_count = tally_t'(u_queue_link.lane_count[0][watch_local])
      + tally_t'(u_queue_link.lane_count[1][watch_local]);
  assign both_heads = u_queue_link.lane_count[0][watch_local] != '0
      && u_queue_link.lane_count[1][watch_local] != '0;

  always_comb begin
    if (rst_n) begin
      c_double_append : cover (staged == 2'b11);
      c_double_append_pop : cover (staged == 2'b11 && watch_pop && table_count == tally_t'(1));
      c_lane_order : cover (expect_first && second_in && first_lane == 1'b0
          && node_lane[second_node] == 1'b1);
      c_refill : cover (watch_pop && u_queue_link.g_lane[1].fill_valid
          && u_queue_link.g_lane[1].fill_queue == watch_local);
      c_stamp_wrap : cover (watch_pop && both_heads
          && head_stamp[u_queue_link.pop_lane] > head_stamp[!u_queue_link.pop_lane]);
      c_pair_wrap : cover (staged == 2'b11 && u_queue_link.lane_app_stamp[1] == '0);
    end
  end
`endif

endmodule
