// Queue link manager of one dequeue half. Each queue is one sub-queue per enqueue
// lane, and every sub-queue keeps its head and second packet in flops and the rest
// as a list in its lane's packet link RAM, where the word of node n holds n's
// successor and its descriptor. A pop hands out the head at once, promotes the
// second and reads the link of the new head to refill the second slot two cycles
// later, which is exactly when the next pop of that queue may come. With two lanes
// every append carries its queue's next stamp, and a pop takes the sub-queue whose
// head has the older one.
module ltm_queue_link
  import ltm_pkg::*;
#(
    parameter int unsigned HALF = 0
) (
    input logic                  clk,
    input logic                  rst_n,
          ltm_link_if.dst        link     [LANES],
          ltm_queue_if.qlink     queue,
          ltm_cell_link_if.qlink cell_link,
          ltm_port_if.qlink      port,
          ltm_age_if.qlink       age,
          ltm_cfg_if.qlink       cfg
);

  localparam int unsigned COUNT_W = $clog2(NUM_NODES + 1);
  localparam int unsigned LINK_ADDR_W = $clog2(NUM_NODES);
  localparam int unsigned LOCAL_W = $clog2(HALF_QUEUES);

  // A stamp is one bit wider than a node id, so two heads of one queue, fewer than
  // NUM_NODES appends apart, are always less than half the stamp range apart.
  localparam int unsigned STAMP_W = LANES > 1 ? NODE_W + 1 : 1;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [LOCAL_W-1:0] local_t;
  typedef logic [STAMP_W-1:0] stamp_t;

  // The stamp sits in the low bits, so the one-lane RAM word drops it and keeps
  // its released layout.
  typedef struct packed {
    node_t  node;
    desc_t  desc;
    stamp_t stamp;
  } packet_t;

  localparam int unsigned PACKET_W = $bits(packet_t);
  localparam int unsigned LINK_W = LANES > 1 ? PACKET_W : PACKET_W - STAMP_W;

  // Queue numbers of this half
  function automatic local_t local_of(input queue_t queue_id);
    if (HALVES > 1) begin
      return local_t'({queue_id[QUEUE_W-1:CLASS_W+1], queue_id[CLASS_W-1:0]});
    end
    return local_t'(queue_id);
  endfunction

  function automatic queue_t global_of(input local_t local_id);
    if (HALVES > 1) begin
      return queue_t'({local_id[LOCAL_W-1:CLASS_W], half_t'(HALF), local_id[CLASS_W-1:0]});
    end
    return queue_t'(local_id);
  endfunction

  function automatic logic in_half(input queue_t queue_id);
    return HALVES == 1 || half_of_queue(queue_id) == half_t'(HALF);
  endfunction

  // Stamp a is older than stamp b
  function automatic logic older(input stamp_t a, input stamp_t b);
    stamp_t difference;
    difference = a - b;
    return difference[STAMP_W-1];
  endfunction

  // Lane views of the sub-queues
  logic    [      LANES-1:0]                  app_in;
  local_t                                     app_in_queue     [      LANES];
  stamp_t                                     app_in_stamp     [      LANES];
  logic    [      LANES-1:0]                  lane_app_valid;
  local_t                                     lane_app_queue   [      LANES];
  logic    [      LANES-1:0][HALF_QUEUES-1:0] lane_zero;
  logic    [      LANES-1:0][HALF_QUEUES-1:0] lane_app_hit;
  count_t                                     lane_count       [      LANES] [HALF_QUEUES];
  packet_t                                    lane_head        [      LANES] [HALF_QUEUES];
  packet_t                                    lane_done        [      LANES];
  cell_t                                      lane_rd_next     [      LANES];

  // Pop merge
  local_t                                     pop_local;
  lane_t                                      pop_lane;
  logic    [HALF_QUEUES-1:0]                  table_held;
  lane_t                                      head_lane        [HALF_QUEUES];
  logic    [HALF_QUEUES-1:0]                  queue_empty;
  packet_t                                    merged_head      [HALF_QUEUES];
  node_t                                      popped_node;
  desc_t                                      popped_desc;

  // Views for the bound checkers
  logic    [      LANES-1:0]                  lane_link_valid;
  cell_t   [      LANES-1:0]                  lane_link_cell;
  cell_t   [      LANES-1:0]                  lane_link_next;
  queue_t  [      LANES-1:0]                  lane_link_queue;
  node_t   [      LANES-1:0]                  lane_link_node;
  desc_t   [      LANES-1:0]                  lane_link_desc;
  stamp_t                                     lane_head_stamp  [      LANES] [HALF_QUEUES];
  stamp_t                                     lane_second_stamp[      LANES] [HALF_QUEUES];
  stamp_t                                     lane_app_stamp   [      LANES];
  logic    [      LANES-1:0]                  lane_read_valid;
  node_t                                      lane_read_node   [      LANES];
  logic    [      LANES-1:0]                  lane_write_valid;
  node_t                                      lane_write_node  [      LANES];
  logic    [      LANES-1:0]                  lane_fill_valid;
  local_t                                     lane_fill_queue  [      LANES];

  // Cell-link reads
  lane_t                                      rd_lane;

  assign pop_local = local_of(queue.pop_queue);

  // Appends of this half and their stamps
  for (genvar l = 0; l < LANES; l++) begin : g_app_in
    assign app_in[l] = link[l].app_valid && in_half(link[l].app_queue);
    assign app_in_queue[l] = local_of(link[l].app_queue);
    assign lane_link_valid[l] = link[l].link_valid;
    assign lane_link_cell[l] = link[l].link_cell;
    assign lane_link_next[l] = link[l].link_next;
    assign lane_link_queue[l] = link[l].app_queue;
    assign lane_link_node[l] = link[l].app_node;
    assign lane_link_desc[l] = link[l].app_desc;
  end

  if (LANES > 1) begin : g_stamp
    stamp_t next_stamp [HALF_QUEUES];
    logic   same_queue;

    assign same_queue = app_in[0] && app_in[1] && app_in_queue[0] == app_in_queue[1];
    assign app_in_stamp[0] = next_stamp[app_in_queue[0]];
    assign app_in_stamp[1] = next_stamp[app_in_queue[1]] + stamp_t'(same_queue);

    for (genvar q = 0; q < HALF_QUEUES; q++) begin : g_queue
      logic [1:0] hits;

      assign hits = 2'(app_in[0] && app_in_queue[0] == local_t'(q))
          + 2'(app_in[1] && app_in_queue[1] == local_t'(q));

      // The stamp wrap proof leaves the stamps out of reset, so they start from a free
      // value and the wrap falls within its depth
      always_ff @(posedge clk) begin
        if (!rst_n) begin
`ifndef LTM_FORMAL_FREE_STAMPS
          next_stamp[q] <= '0;
`endif
        end else begin
          next_stamp[q] <= next_stamp[q] + stamp_t'(hits);
        end
      end
    end
  end else begin : g_no_stamp
    assign app_in_stamp[0] = '0;
  end

  // Sub-queues, one set per lane
  for (genvar l = 0; l < LANES; l++) begin : g_lane

    // Append stage
    logic                      app_valid;
    local_t                    app_queue;
    packet_t                   app_packet;

    // Queue table
    packet_t                   head           [HALF_QUEUES];
    packet_t                   second         [HALF_QUEUES];
    node_t                     tail           [HALF_QUEUES];
    count_t                    count          [HALF_QUEUES];
    logic    [HALF_QUEUES-1:0] count_zero;
    logic    [HALF_QUEUES-1:0] count_one;
    logic    [HALF_QUEUES-1:0] count_two;
    logic    [HALF_QUEUES-1:0] count_ge2;
    logic    [HALF_QUEUES-1:0] count_ge3;
    logic    [HALF_QUEUES-1:0] pop_hit;
    logic    [HALF_QUEUES-1:0] app_hit;
    logic    [HALF_QUEUES-1:0] fill_hit;

    // Second-slot refill and link writes
    logic                      read_valid;
    local_t                    read_queue;
    node_t                     read_node;
    logic                      fill_valid;
    local_t                    fill_queue;
    packet_t                   fill_packet;
    logic                      write_valid;
    node_t                     write_node;
    packet_t                   write_packet;

    // Pop and append decisions
    logic                      pop_valid;
    logic                      pop_meets_app;
    logic                      pop_meets_fill;
    logic                      pop_takes_app;
    logic                      app_meets_pop;
    packet_t                   done_packet;

    assign pop_valid = queue.pop_valid && pop_lane == lane_t'(l);

    // Append stage
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        app_valid <= 1'b0;
      end else begin
        app_valid <= app_in[l];
      end
    end

    always_ff @(posedge clk) begin
      if (app_in[l]) begin
        app_queue        <= app_in_queue[l];
        app_packet.node  <= link[l].app_node;
        app_packet.desc  <= link[l].app_desc;
        app_packet.stamp <= app_in_stamp[l];
      end
    end

    assign lane_app_valid[l] = app_valid;
    assign lane_app_queue[l] = app_queue;
    assign lane_app_stamp[l] = app_packet.stamp;

    // Queue table entries
    for (genvar q = 0; q < HALF_QUEUES; q++) begin : g_queue
      assign count_zero[q] = (count[q] == '0);
      assign count_one[q]  = (count[q] == count_t'(1));
      assign count_two[q]  = (count[q] == count_t'(2));
      assign count_ge2[q]  = !count_zero[q] && !count_one[q];
      assign count_ge3[q]  = count_ge2[q] && !count_two[q];
      assign pop_hit[q]    = pop_valid && (pop_local == local_t'(q));
      assign app_hit[q]    = app_valid && (app_queue == local_t'(q));
      assign fill_hit[q]   = fill_valid && (fill_queue == local_t'(q));

      // Head: the staged append, the arriving refill or the second
      always_ff @(posedge clk) begin
        if (pop_hit[q]) begin
          if (count_ge2[q]) begin
            head[q] <= fill_hit[q] ? fill_packet : second[q];
          end else if (app_hit[q]) begin
            head[q] <= app_packet;
          end
        end else if (app_hit[q] && count_zero[q]) begin
          head[q] <= app_packet;
        end
      end

      // A pop of a sub-queue with three packets or more leaves the second slot
      // stale until its refill lands, so nothing here writes it in that case.
      always_ff @(posedge clk) begin
        if (pop_hit[q]) begin
          if (count_two[q] && app_hit[q]) begin
            second[q] <= app_packet;
          end
        end else if (fill_hit[q]) begin
          second[q] <= fill_packet;
        end else if (app_hit[q] && count_one[q]) begin
          second[q] <= app_packet;
        end
      end

      always_ff @(posedge clk) begin
        if (app_hit[q]) begin
          tail[q] <= app_packet.node;
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          count[q] <= '0;
        end else if (app_hit[q] && !pop_hit[q]) begin
          count[q] <= count[q] + count_t'(1);
        end else if (pop_hit[q] && !app_hit[q]) begin
          count[q] <= count[q] - count_t'(1);
        end
      end

      assign lane_zero[l][q]    = count_zero[q];
      assign lane_app_hit[l][q] = app_hit[q];
      assign lane_count[l][q]   = count[q];
      assign lane_head[l][q]    = head[q];
      assign lane_head_stamp[l][q] = head[q].stamp;
      assign lane_second_stamp[l][q] = second[q].stamp;
    end

    // Pop selection. The append is reported in the cycle it is staged, so a pop
    // may find the sub-queue empty and take the staged append instead.
    assign pop_meets_app = app_valid && (app_queue == pop_local);
    assign pop_meets_fill = fill_valid && (fill_queue == pop_local);
    assign pop_takes_app = count_zero[pop_local] && pop_meets_app;
    assign done_packet = pop_takes_app ? app_packet : head[pop_local];
    assign lane_done[l] = done_packet;

    // Refill request: the link word of the new head names the next second. A
    // pop that meets its own refill takes the new head's node id straight from
    // the RAM output, because the refill lands in the earliest cycle of that pop.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_valid <= 1'b0;
        fill_valid <= 1'b0;
      end else begin
        read_valid <= pop_valid && count_ge3[pop_local];
        fill_valid <= read_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (pop_valid) begin
        read_queue <= pop_local;
        read_node  <= pop_meets_fill ? fill_packet.node : second[pop_local].node;
      end
    end

    always_ff @(posedge clk) begin
      if (read_valid) begin
        fill_queue <= read_queue;
      end
    end

    // Link write behind the tail, when two packets or more stay after a pop
    assign app_meets_pop = pop_valid && (pop_local == app_queue);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_valid <= 1'b0;
      end else begin
        write_valid <= app_valid && (app_meets_pop ? count_ge3[app_queue] : count_ge2[app_queue]);
      end
    end

    always_ff @(posedge clk) begin
      if (app_valid) begin
        write_node   <= tail[app_queue];
        write_packet <= app_packet;
      end
    end

    assign lane_read_valid[l]  = read_valid;
    assign lane_read_node[l]   = read_node;
    assign lane_write_valid[l] = write_valid;
    assign lane_write_node[l]  = write_node;
    assign lane_fill_valid[l]  = fill_valid;
    assign lane_fill_queue[l]  = fill_queue;

    if (LANES > 1) begin : g_stamped
      ltm_ram_1r1w #(
          .DEPTH(NUM_NODES),
          .WIDTH(LINK_W)
      ) u_packet_link (
          .clk    (clk),
          .rd_en  (read_valid),
          .rd_addr(LINK_ADDR_W'(read_node)),
          .rd_data(fill_packet),
          .wr_en  (write_valid),
          .wr_addr(LINK_ADDR_W'(write_node)),
          .wr_data(write_packet)
      );
    end else begin : g_plain
      logic [LINK_W-1:0] fill_word;

      ltm_ram_1r1w #(
          .DEPTH(NUM_NODES),
          .WIDTH(LINK_W)
      ) u_packet_link (
          .clk    (clk),
          .rd_en  (read_valid),
          .rd_addr(LINK_ADDR_W'(read_node)),
          .rd_data(fill_word),
          .wr_en  (write_valid),
          .wr_addr(LINK_ADDR_W'(write_node)),
          .wr_data(LINK_W'(write_packet >> STAMP_W))
      );

      assign fill_packet = {fill_word, stamp_t'(0)};
    end

    // Cell chains of this lane. Only multicast writes reach both halves.
    ltm_cell_link u_cell_link (
        .clk       (clk),
        .rst_n     (rst_n),
        .link_valid(link[l].link_valid && (HALVES == 1 || link[l].link_halves[HALF])),
        .link_cell (link[l].link_cell),
        .link_next (link[l].link_next),
        .rd_valid  (cell_link.rd_valid && (LANES == 1 || cell_link.rd_lane == lane_t'(l))),
        .rd_cell   (cell_link.rd_cell),
        .rd_next   (lane_rd_next[l])
    );
  end

  // Pop merge: the older of the sub-queue heads, and with no head in the table the
  // staged append of the lowest lane, which is younger than any table entry
  for (genvar q = 0; q < HALF_QUEUES; q++) begin : g_merge
    if (LANES > 1) begin : g_two
      assign table_held[q] = !lane_zero[0][q] || !lane_zero[1][q];
      assign head_lane[q] = lane_zero[0][q] ? 1'b1 : lane_zero[1][q] ? 1'b0 : older(
          lane_head[1][q].stamp, lane_head[0][q].stamp
      );
    end else begin : g_one
      assign table_held[q] = !lane_zero[0][q];
      assign head_lane[q]  = '0;
    end

    assign merged_head[q] = (LANES > 1 && head_lane[q] != '0) ? lane_head[LANES-1][q]
        : lane_head[0][q];
  end

  if (LANES > 1) begin : g_pop_lane
    assign pop_lane = table_held[pop_local] ? head_lane[pop_local]
        : !(lane_app_valid[0] && lane_app_queue[0] == pop_local);
  end else begin : g_pop_one
    assign pop_lane = '0;
  end

  // Popped packet
  assign popped_node = (LANES > 1 && pop_lane != '0) ? lane_done[LANES-1].node : lane_done[0].node;
  assign popped_desc = (LANES > 1 && pop_lane != '0) ? lane_done[LANES-1].desc : lane_done[0].desc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue.done_valid <= 1'b0;
    end else begin
      queue.done_valid <= queue.pop_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (queue.pop_valid) begin
      queue.done_queue <= queue.pop_queue;
      queue.done_node  <= popped_node;
      queue.done_desc  <= popped_desc;
      queue.done_tier  <= queue.pop_tier;
      queue.done_lane  <= pop_lane;
    end
  end

  // Append reports, global queue numbers
  for (genvar l = 0; l < LANES; l++) begin : g_report
    assign queue.app_valid[l] = lane_app_valid[l];
    assign queue.app_queue[l] = global_of(lane_app_queue[l]);
  end

  // Empty flags, the other half's queues read empty
  always_comb begin
    queue_empty = '1;
    for (int unsigned l = 0; l < LANES; l++) begin
      queue_empty &= lane_zero[l] & ~lane_app_hit[l];
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue_view
    if (in_half(queue_t'(q))) begin : g_own
      assign queue.empty[q] = queue_empty[local_of(queue_t'(q))];
    end else begin : g_other
      assign queue.empty[q] = 1'b1;
    end
  end

  // Cell-link read answers from the lane that was read
  if (LANES > 1) begin : g_rd_lane
    always_ff @(posedge clk) begin
      if (cell_link.rd_valid) begin
        rd_lane <= cell_link.rd_lane;
      end
    end
  end else begin : g_rd_one
    assign rd_lane = '0;
  end

  assign cell_link.rd_next = (LANES > 1 && rd_lane != '0) ? lane_rd_next[LANES-1] : lane_rd_next[0];

  // Port and statistics views
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign port.queues_empty[p] = &queue.empty[p*NUM_CLASSES+:NUM_CLASSES];
  end

  occ_t   stat_packets;
  local_t stat_local;

  assign stat_local = local_of(cfg.stat_queue);

  always_comb begin
    stat_packets = '0;
    if (in_half(cfg.stat_queue)) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        stat_packets += occ_t'(lane_count[l][stat_local]) + occ_t'(lane_app_hit[l][stat_local]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg.stat_q_packets <= '0;
    end else begin
      cfg.stat_q_packets <= stat_packets;
    end
  end

  // Head stamps for aging, from the sub-queue a pop would take. The head flops are
  // never left waiting on the RAM: a pop promotes the second, and the next pop, two
  // cycles on at the earliest, takes the refill straight into the head. So the head
  // is current whenever the count is not zero.
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_age
    if (in_half(queue_t'(q))) begin : g_own
      assign age.head_ts[q] = merged_head[local_of(queue_t'(q))].desc.timestamp;
      assign age.head_ok[q] = table_held[local_of(queue_t'(q))];
    end else begin : g_other
      assign age.head_ts[q] = '0;
      assign age.head_ok[q] = 1'b0;
    end
  end

endmodule
