// Dequeue engine. Each port has a descriptor FIFO and a read address register
// that hands one cell to egress in the port's calendar slot, against credit.
// A separate maintenance walker frees the cells of flushed, drained and failed
// packets, using the cell-link read port in cycles the ports leave free.
module ltm_dequeue
  import ltm_pkg::*;
#(
    parameter int unsigned HALF = 0
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    output logic                   [NUM_PORTS-1:0] egr_valid,
    output cell_t                                  egr_cell,
    output logic                                   egr_sop,
    output logic                                   egr_eop,
    output logic                   [    LEN_W-1:0] egr_len,
    output logic                   [  CLASS_W-1:0] egr_tc,
    output logic                                   egr_ce,
    output tag_t                                   egr_tag,
           ltm_slot_if.deq                         slot,
           ltm_queue_if.deq                        queue,
           ltm_cell_link_if.walker                 cell_link,
           ltm_release_if.src                      maint_rel,
           ltm_chain_if.sink                       chain,
           ltm_egress_if.deq                       egress,
           ltm_port_if.deq                         port,
           ltm_id_return_if.deq                    ret,
           ltm_wd_if.deq                           wd,
           ltm_cfg_if.deq                          cfg
);

  // Descriptors per port FIFO, beside the packet in the read address register
  localparam int unsigned DESC_DEPTH = 4;
  // Work items of the maintenance walker
  localparam int unsigned WORK_DEPTH = 8;
  // Cycles from a sampled drain request to the done_valid of its pop, at most
  localparam int unsigned DRAIN_LEAD = 4;
  // Refused link reads after which the maintenance walker goes first
  localparam int unsigned STARVE_LIMIT = 7;

  localparam int unsigned COUNT_W = $clog2((DESC_DEPTH + 1) * MAX_PKT_CELLS + 1);
  localparam int unsigned COMMIT_W = egress.COMMIT_W;
  localparam int unsigned STARVE_W = $clog2(STARVE_LIMIT + 1);

  // Popped descriptors
  logic                     done_maint;
  logic                     done_emit;
  port_t                    done_port;
  logic   [PKT_CELLS_W-1:0] done_cells;
  tag_t                     done_tag;

  // Port walkers
  logic   [ HALF_PORTS-1:0] walker_push;
  logic   [ HALF_PORTS-1:0] walker_ready;
  logic   [ HALF_PORTS-1:0] walker_more;
  cell_t                    walker_cell      [HALF_PORTS];
  logic   [ HALF_PORTS-1:0] walker_sop;
  logic   [      LEN_W-1:0] walker_len       [HALF_PORTS];
  logic   [    CLASS_W-1:0] walker_tc        [HALF_PORTS];
  logic   [ HALF_PORTS-1:0] walker_ce;
  tag_t                     walker_tag       [HALF_PORTS];
  lane_t                    walker_lane      [HALF_PORTS];
  logic   [PKT_CELLS_W-1:0] walker_cells_left[HALF_PORTS];
  logic   [PKT_CELLS_W-1:0] walker_resv_left [HALF_PORTS];
  logic   [ HALF_PORTS-1:0] walker_idle;
  logic   [    COUNT_W-1:0] walker_committed [HALF_PORTS];

  // Emission and the cell-link read port
  logic   [ HALF_PORTS-1:0] emit;
  logic   [HALF_PORT_W-1:0] slot_index;
  logic                     port_read;
  logic                     maint_want;
  logic                     maint_grant;
  logic                     maint_forced;
  logic   [   STARVE_W-1:0] starve;
  cell_t                    maint_cell;
  lane_t                    maint_lane;

  // Hand-off of down ports, partial chains and the work queue
  logic   [ HALF_PORTS-1:0] hand_req;
  logic   [ HALF_PORTS-1:0] hand_off;
  logic   [HALF_PORT_W-1:0] hand_port;
  logic                     chain_held;
  cell_t                    chain_head;
  logic   [PKT_CELLS_W-1:0] chain_cells;
  tag_t                     chain_tag;
  lane_t                    chain_lane;
  logic                     prefer_chain;
  logic                     side_room;
  logic                     take_chain;
  logic                     take_hand;
  logic                     work_push;
  cell_t                    work_cell;
  logic   [PKT_CELLS_W-1:0] work_cells;
  logic   [PKT_CELLS_W-1:0] work_resv_cells;
  tag_t                     work_tag;
  logic                     work_charged;
  logic                     work_tracked;
  queue_t                   work_queue;
  lane_t                    work_lane;
  logic                     work_room;
  logic                     drain_room;
  logic   [HALF_QUEUES-1:0] queue_busy;

  // Flush state
  logic   [HALF_QUEUES-1:0] flush_pending;

  // Popped descriptors
  assign done_maint = queue.done_valid && maint_tier(queue.done_tier);
  assign done_emit  = queue.done_valid && !maint_tier(queue.done_tier);
  assign done_port  = port_of_queue(queue.done_queue);
  assign done_cells = cells_of_len(queue.done_desc.len);

  always_comb begin
    done_tag           = '0;
    done_tag.mcast     = queue.done_desc.mcast;
    done_tag.rcount_m1 = queue.done_desc.rcount_m1;
    done_tag.src_port  = queue.done_desc.src_port;
    done_tag.pri       = queue.done_desc.pri;
  end

  // Ids of popped replica nodes go back to the id list
  assign ret.valid = queue.done_valid && queue.done_node[NODE_W-1];
  assign ret.id = queue.done_node[REPLICA_W-1:0];

  // Port walkers of this half, by local index
  for (genvar p = 0; p < HALF_PORTS; p++) begin : g_port
    localparam port_t PORT = half_port(HALF, p);

    assign walker_push[p] = done_emit && (done_port == PORT);

    ltm_port_walker #(
        .DESC_DEPTH(DESC_DEPTH),
        .COUNT_W   (COUNT_W)
    ) u_walker (
        .clk            (clk),
        .rst_n          (rst_n),
        .push           (walker_push[p]),
        .push_head      (queue.done_desc.head),
        .push_len       (queue.done_desc.len),
        .push_cells     (done_cells),
        .push_resv_cells(queue.done_desc.resv_cells),
        .push_tc        (queue.done_queue[CLASS_W-1:0]),
        .push_ce        (queue.done_desc.ce),
        .push_tag       (done_tag),
        .push_lane      (queue.done_lane),
        .emit           (emit[p]),
        .rd_next        (cell_link.rd_next),
        .hand_off       (hand_off[p]),
        .ready          (walker_ready[p]),
        .more           (walker_more[p]),
        .current_cell   (walker_cell[p]),
        .sop            (walker_sop[p]),
        .len            (walker_len[p]),
        .tc             (walker_tc[p]),
        .ce             (walker_ce[p]),
        .tag            (walker_tag[p]),
        .lane           (walker_lane[p]),
        .cells_left     (walker_cells_left[p]),
        .resv_left      (walker_resv_left[p]),
        .idle           (walker_idle[p]),
        .committed      (walker_committed[p])
    );

    // Emission in the port's slot, against credit. A multicast cell waits while
    // the cell pool holds multicast, also in mid-packet, so that the counted
    // egress releases run out and the walker's counted release gets through.
    assign emit[p] = slot.slot_valid && (slot.slot_port == PORT) && slot.credit_ok[PORT]
        && port.up[PORT] && walker_ready[p] && !(walker_more[p] && maint_forced)
        && !(walker_tag[p].mcast && maint_rel.mcast_hold);

    if (COUNT_W > COMMIT_W) begin : g_saturate
      assign egress.committed[PORT] = (walker_committed[p] > COUNT_W'({COMMIT_W{1'b1}})) ?
          '1 : COMMIT_W'(walker_committed[p]);
    end else if (COUNT_W == COMMIT_W) begin : g_direct
      assign egress.committed[PORT] = walker_committed[p];
    end else begin : g_extend
      assign egress.committed[PORT] = COMMIT_W'(walker_committed[p]);
    end

    assign hand_req[p] = walker_ready[p] && !port.up[PORT];
  end

  // Ports of the other half: nothing committed, nothing sent
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_other_port
    if (half_of_port(port_t'(p)) != half_t'(HALF)) begin : g_other
      assign egress.committed[p] = '0;
    end
  end

  // Egress outputs
  always_comb begin
    egr_valid = '0;
    for (int unsigned p = 0; p < HALF_PORTS; p++) begin
      egr_valid[half_port(HALF, p)] = emit[p];
    end
  end

  assign slot_index = HALF_PORT_W'(port_in_half(slot.slot_port));
  assign egr_cell = walker_cell[slot_index];
  assign egr_sop = walker_sop[slot_index];
  assign egr_eop = !walker_more[slot_index];
  assign egr_len = walker_len[slot_index];
  assign egr_tc = walker_tc[slot_index];
  assign egr_ce = walker_ce[slot_index];
  assign egr_tag = walker_tag[slot_index];
  assign slot.emit_valid = |emit;
  assign slot.emit_port = slot.slot_port;

  // Cell-link read port, ports first unless maintenance has waited too long.
  // In a forced cycle a port whose cell needs a link read skips its slot, and
  // a last cell still goes out.
  assign port_read = |(emit & walker_more);
  assign maint_forced = maint_want && (starve == STARVE_W'(STARVE_LIMIT));
  assign maint_grant = maint_want && !port_read;
  assign cell_link.rd_valid = port_read || maint_grant;
  assign cell_link.rd_cell = port_read ? egr_cell : maint_cell;
  assign cell_link.rd_lane = port_read ? walker_lane[slot_index] : maint_lane;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      starve <= '0;
    end else if (!maint_want || maint_grant) begin
      starve <= '0;
    end else if (!maint_forced) begin
      starve <= starve + 1'b1;
    end
  end

  // Partial chains, held one at a time
  assign chain.ready = !chain_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chain_held <= 1'b0;
    end else if (chain.valid && chain.ready) begin
      chain_held <= 1'b1;
    end else if (take_chain) begin
      chain_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (chain.valid && chain.ready) begin
      chain_head  <= chain.head;
      chain_cells <= chain.cells;
      chain_tag   <= chain.tag;
      chain_lane  <= chain.lane;
    end
  end

  // Lowest down port with a packet in its read address register
  always_comb begin
    hand_port = '0;
    for (int unsigned p = HALF_PORTS; p > 0; p--) begin
      if (hand_req[p-1]) begin
        hand_port = HALF_PORT_W'(p - 1);
      end
    end
  end

  // Work queue, maintenance pops first, then chains and hand-offs in turn.
  // A maintenance pop cannot be held, so drain requests stop while fewer than
  // DRAIN_LEAD + 1 entries are free.
  assign side_room  = work_room && !done_maint;
  assign take_chain = side_room && chain_held && (prefer_chain || (hand_req == '0));
  assign take_hand  = side_room && (hand_req != '0) && !take_chain;
  assign work_push  = done_maint || take_chain || take_hand;

  always_comb begin
    hand_off = '0;
    hand_off[hand_port] = take_hand;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_chain <= 1'b0;
    end else if (take_chain) begin
      prefer_chain <= 1'b0;
    end else if (take_hand) begin
      prefer_chain <= 1'b1;
    end
  end

  always_comb begin
    if (done_maint) begin
      work_cell       = queue.done_desc.head;
      work_cells      = done_cells;
      work_resv_cells = queue.done_desc.resv_cells;
      work_tag        = done_tag;
      work_charged    = 1'b1;
      work_tracked    = 1'b1;
      work_queue      = queue.done_queue;
      work_lane       = queue.done_lane;
    end else if (take_chain) begin
      work_cell       = chain_head;
      work_cells      = chain_cells;
      work_resv_cells = '0;
      work_tag        = chain_tag;
      work_charged    = 1'b0;
      work_tracked    = 1'b0;
      work_queue      = '0;
      work_lane       = chain_lane;
    end else begin
      work_cell       = walker_cell[hand_port];
      work_cells      = walker_cells_left[hand_port];
      work_resv_cells = walker_resv_left[hand_port];
      work_tag        = walker_tag[hand_port];
      work_tag.resv   = 1'b0;
      work_charged    = 1'b1;
      work_tracked    = 1'b1;
      work_queue      = {half_port(HALF, 32'(hand_port)), walker_tc[hand_port]};
      work_lane       = walker_lane[hand_port];
    end
  end

  ltm_maint_walker #(
      .HALF         (HALF),
      .WORK_DEPTH   (WORK_DEPTH),
      .DRAIN_RESERVE(DRAIN_LEAD + 1)
  ) u_maint_walker (
      .clk            (clk),
      .rst_n          (rst_n),
      .push           (work_push),
      .push_cell      (work_cell),
      .push_cells     (work_cells),
      .push_resv_cells(work_resv_cells),
      .push_tag       (work_tag),
      .push_charged   (work_charged),
      .push_tracked   (work_tracked),
      .push_queue     (work_queue),
      .push_lane      (work_lane),
      .room           (work_room),
      .drain_room     (drain_room),
      .rd_want        (maint_want),
      .rd_grant       (maint_grant),
      .rd_cell        (maint_cell),
      .rd_lane        (maint_lane),
      .rd_next        (cell_link.rd_next),
      .maint_rel      (maint_rel),
      .queue_busy     (queue_busy)
  );

  // Queue flush, pending until the queue is empty and its packets are freed
  for (genvar q = 0; q < HALF_QUEUES; q++) begin : g_queue
    localparam queue_t QUEUE = half_queue(HALF, q);
    logic start;
    logic maint_done;
    logic finished;

    assign start = cfg.flush_valid && (cfg.flush_queue == QUEUE);
    assign maint_done = done_maint && (queue.done_queue == QUEUE);
    assign finished = queue.empty[QUEUE] && !egress.inflight[QUEUE] && !queue_busy[q]
        && !maint_done;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        flush_pending[q] <= 1'b0;
      end else if (start) begin
        flush_pending[q] <= 1'b1;
      end else if (finished) begin
        flush_pending[q] <= 1'b0;
      end
    end

    // Drain requests, a queue in a pause storm is drained like a flushed one
    assign egress.drain[QUEUE] = (flush_pending[q] || !port.up[port_of_queue(
        QUEUE
    )] || wd.storm[QUEUE]) && drain_room;

    assign cfg.flush_done[QUEUE] = !flush_pending[q];
  end

  // Queues of the other half are neither drained nor reported flushed
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_other_queue
    if (half_of_queue(queue_t'(q)) != half_t'(HALF)) begin : g_other
      assign egress.drain[q]   = 1'b0;
      assign cfg.flush_done[q] = 1'b0;
    end
  end

  // Aging pops share the drain reserve, one maintenance pick per slot for both
  assign egress.maint_room = drain_room;

  // Idle reports for the drained status, the other half's ports read as idle
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_idle
    if (half_of_port(port_t'(p)) != half_t'(HALF)) begin : g_other
      assign port.deq_idle[p] = 1'b1;
    end else begin : g_own
      localparam int unsigned INDEX = p / HALVES;

      assign port.deq_idle[p] = walker_idle[INDEX]
          && (queue_busy[INDEX*NUM_CLASSES+:NUM_CLASSES] == '0)
          && !(queue.done_valid && (done_port == port_t'(p)));
    end
  end

endmodule
