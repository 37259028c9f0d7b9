// Queue link manager. Every queue keeps its head and second packet in flops
// and the rest as a list in the packet link RAM, where the word of node n holds
// n's successor and its descriptor. A pop hands out the head at once, promotes
// the second and reads the link of the new head to refill the second slot two
// cycles later, which is exactly when the next pop of that queue may come.
module ltm_queue_link
  import ltm_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
          ltm_link_if.dst        link,
          ltm_queue_if.qlink     queue,
          ltm_cell_link_if.qlink cell_link,
          ltm_port_if.qlink      port,
          ltm_age_if.qlink       age,
          ltm_cfg_if.qlink       cfg
);

  localparam int unsigned COUNT_W = $clog2(NUM_NODES + 1);
  localparam int unsigned LINK_ADDR_W = $clog2(NUM_NODES);

  typedef logic [COUNT_W-1:0] count_t;

  typedef struct packed {
    node_t node;
    desc_t desc;
  } packet_t;

  // Append stage
  logic                     app_valid;
  queue_t                   app_queue;
  packet_t                  app_packet;

  // Queue table
  packet_t                  head           [NUM_QUEUES];
  packet_t                  second         [NUM_QUEUES];
  node_t                    tail           [NUM_QUEUES];
  count_t                   count          [NUM_QUEUES];
  logic    [NUM_QUEUES-1:0] count_zero;
  logic    [NUM_QUEUES-1:0] count_one;
  logic    [NUM_QUEUES-1:0] count_two;
  logic    [NUM_QUEUES-1:0] count_ge2;
  logic    [NUM_QUEUES-1:0] count_ge3;
  logic    [NUM_QUEUES-1:0] pop_hit;
  logic    [NUM_QUEUES-1:0] app_hit;
  logic    [NUM_QUEUES-1:0] fill_hit;

  // Second-slot refill and link writes
  logic                     read_valid;
  queue_t                   read_queue;
  node_t                    read_node;
  logic                     fill_valid;
  queue_t                   fill_queue;
  packet_t                  fill_packet;
  logic                     write_valid;
  node_t                    write_node;
  packet_t                  write_packet;

  // Pop and append decisions
  logic                     pop_meets_app;
  logic                     pop_meets_fill;
  logic                     pop_takes_app;
  logic                     app_meets_pop;
  packet_t                  done_packet;

  // Append stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      app_valid <= 1'b0;
    end else begin
      app_valid <= link.app_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (link.app_valid) begin
      app_queue       <= link.app_queue;
      app_packet.node <= link.app_node;
      app_packet.desc <= link.app_desc;
    end
  end

  assign queue.app_valid = app_valid;
  assign queue.app_queue = app_queue;

  // Queue table entries
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    assign count_zero[q] = (count[q] == '0);
    assign count_one[q]  = (count[q] == count_t'(1));
    assign count_two[q]  = (count[q] == count_t'(2));
    assign count_ge2[q]  = !count_zero[q] && !count_one[q];
    assign count_ge3[q]  = count_ge2[q] && !count_two[q];
    assign pop_hit[q]    = queue.pop_valid && (queue.pop_queue == queue_t'(q));
    assign app_hit[q]    = app_valid && (app_queue == queue_t'(q));
    assign fill_hit[q]   = fill_valid && (fill_queue == queue_t'(q));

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

    // A pop of a queue with three packets or more leaves the second slot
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

    assign queue.empty[q] = count_zero[q] && !app_hit[q];
  end

  // Pop selection. The append is reported in the cycle it is staged, so a pop
  // may find the table empty and take the staged append instead.
  assign pop_meets_app = app_valid && (app_queue == queue.pop_queue);
  assign pop_meets_fill = fill_valid && (fill_queue == queue.pop_queue);
  assign pop_takes_app = count_zero[queue.pop_queue] && pop_meets_app;
  assign done_packet = pop_takes_app ? app_packet : head[queue.pop_queue];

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
      queue.done_node  <= done_packet.node;
      queue.done_desc  <= done_packet.desc;
      queue.done_tier  <= queue.pop_tier;
    end
  end

  // Refill request: the link word of the new head names the next second. A
  // pop that meets its own refill takes the new head's node id straight from
  // the RAM output, because the refill lands in the earliest cycle of that pop.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      fill_valid <= 1'b0;
    end else begin
      read_valid <= queue.pop_valid && count_ge3[queue.pop_queue];
      fill_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (queue.pop_valid) begin
      read_queue <= queue.pop_queue;
      read_node  <= pop_meets_fill ? fill_packet.node : second[queue.pop_queue].node;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      fill_queue <= read_queue;
    end
  end

  // Link write behind the tail, when two packets or more stay after a pop
  assign app_meets_pop = queue.pop_valid && (queue.pop_queue == app_queue);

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

  ltm_ram_1r1w #(
      .DEPTH(NUM_NODES),
      .WIDTH($bits(packet_t))
  ) u_packet_link (
      .clk    (clk),
      .rd_en  (read_valid),
      .rd_addr(LINK_ADDR_W'(read_node)),
      .rd_data(fill_packet),
      .wr_en  (write_valid),
      .wr_addr(LINK_ADDR_W'(write_node)),
      .wr_data(write_packet)
  );

  // Cell chains
  ltm_cell_link u_cell_link (
      .clk       (clk),
      .rst_n     (rst_n),
      .link_valid(link.link_valid),
      .link_cell (link.link_cell),
      .link_next (link.link_next),
      .rd_valid  (cell_link.rd_valid),
      .rd_cell   (cell_link.rd_cell),
      .rd_next   (cell_link.rd_next)
  );

  // Port and statistics views
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign port.queues_empty[p] = &queue.empty[p*NUM_CLASSES+:NUM_CLASSES];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg.stat_q_packets <= '0;
    end else begin
      cfg.stat_q_packets <= occ_t'(count[cfg.stat_queue]) + occ_t'(app_hit[cfg.stat_queue]);
    end
  end

  // Head stamps for aging. The head flops are never left waiting on the RAM: a pop
  // promotes the second, and the next pop, two cycles on at the earliest, takes the
  // refill straight into the head. So the head is current whenever the count is not zero.
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_age
    assign age.head_ts[q] = head[q].desc.timestamp;
    assign age.head_ok[q] = !count_zero[q];
  end

endmodule
