// Proof harness of a cell's way from the free list through a queue and back: cell pool,
// queue link manager and dequeue engine
module ltm_formal_path
  import ltm_pkg::*;
(
    input logic clk,

    // Symbolic cells, held constant: the tracked cell and a cell of an earlier packet
    input cell_t watch_cell,
    input cell_t ahead_cell,

    // Ingress side: one beat per allocated cell, unicast packets of up to two cells
    input logic beat_valid,
    input logic beat_close,
    input logic beat_class,

    // Scheduler and the egress side
    input logic  pick_valid,
    input logic  pick_class,
    input logic  return_valid,
    input cell_t return_cell
);

  localparam int unsigned USED_PORTS = 1;
  localparam int unsigned PICK_LIMIT = 4;
  localparam int unsigned PACKET_CELLS = 2;

  typedef logic [1:0] refs_t;

  // Where a symbolic cell is
  typedef enum logic [2:0] {
    S_FREE     = 3'd0,
    S_OPEN     = 3'd1,
    S_QUEUED   = 3'd2,
    S_SENT     = 3'd3,
    S_RETURNED = 3'd4
  } stage_e;

  // Queues 0 and 1: classes 0 and 1 of port 0
  function automatic queue_t queue_of(input logic class_bit);
    return {5'b00000, class_bit};
  endfunction

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  cell_t watch_held;
  cell_t ahead_held;

  always_ff @(posedge clk) begin
    watch_held <= watch_cell;
    ahead_held <= ahead_cell;
  end

  ltm_release_if drop_rel[LANES] ();
  ltm_release_if maint_rel[HALVES] ();
  ltm_discharge_if discharge ();
  ltm_cfg_if cfg ();
  ltm_link_if link[LANES] ();
  ltm_id_return_if id_return ();
  ltm_queue_if queue ();
  ltm_cell_link_if cell_link ();
  ltm_chain_if chain ();
  ltm_slot_if slot ();
  ltm_port_if port ();
  ltm_egress_if egress ();
  ltm_age_if age ();
  ltm_wd_if wd ();

  logic                  alloc_valid;
  cell_t                 alloc_cell;
  tag_t                  rel_tag;
  logic  [NUM_PORTS-1:0] egr_valid;
  cell_t                 egr_cell;
  logic                  egr_sop;
  logic                  egr_eop;
  logic  [    LEN_W-1:0] egr_len;
  logic  [  CLASS_W-1:0] egr_tc;
  logic                  egr_ce;
  tag_t                  egr_tag;

  // Units under proof
  ltm_cell_pool u_cell_pool (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_valid(alloc_valid),
      .alloc_ready(beat_valid),
      .alloc_cell (alloc_cell),
      .rel_valid  (return_valid),
      .rel_cell   (return_cell),
      .rel_tag    (rel_tag),
      .drop_rel   (drop_rel),
      .maint_rel  (maint_rel),
      .discharge  (discharge.pool),
      .cfg        (cfg.pool)
  );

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

  ltm_dequeue u_dequeue (
      .clk      (clk),
      .rst_n    (rst_n),
      .egr_valid(egr_valid),
      .egr_cell (egr_cell),
      .egr_sop  (egr_sop),
      .egr_eop  (egr_eop),
      .egr_len  (egr_len),
      .egr_tc   (egr_tc),
      .egr_ce   (egr_ce),
      .egr_tag  (egr_tag),
      .slot     (slot.deq),
      .queue    (queue.deq),
      .cell_link(cell_link.walker),
      .maint_rel(maint_rel[0]),
      .chain    (chain.sink),
      .egress   (egress.deq),
      .port     (port.deq),
      .ret      (id_return.deq),
      .wd       (wd.deq),
      .cfg      (cfg.deq)
  );

  // No drops, flushes, partial chains or maintenance pops
  assign drop_rel[0].valid = 1'b0;
  assign drop_rel[0].ptr = '0;
  assign drop_rel[0].tag = '0;
  assign drop_rel[0].charged = 1'b0;
  assign chain.valid = 1'b0;
  assign chain.head = '0;
  assign chain.cells = '0;
  assign chain.tag = '0;
  assign cfg.mode = MODE_2X100G;
  assign cfg.flush_valid = 1'b0;
  assign cfg.flush_queue = '0;
  assign cfg.stat_queue = '0;
  assign wd.storm = '0;
  assign port.up = {{(NUM_PORTS - USED_PORTS) {1'b0}}, {USED_PORTS{1'b1}}};
  // Port 0 gets a slot with credit in every cycle, which keeps the 30-cycle run within
  // minutes. The dequeue harness covers the stalls.
  assign slot.slot_valid = 1'b1;
  assign slot.slot_port = '0;
  assign slot.credit_ok = {{(NUM_PORTS - USED_PORTS) {1'b0}}, 1'b1};

  // Open packet
  logic                    open_valid;
  cell_t                   open_head;
  cell_t                   open_last;
  logic  [PKT_CELLS_W-1:0] open_cells;
  logic                    append;
  cell_t                   beat_head;
  logic  [PKT_CELLS_W-1:0] beat_cells;

  assign append = beat_valid && beat_close;
  assign beat_head = open_valid ? open_head : alloc_cell;
  assign beat_cells = open_valid ? open_cells + 1'b1 : PKT_CELLS_W'(1);

  always_comb begin
    if (rst_n) begin
      assume (watch_cell == watch_held && ahead_cell == ahead_held);
      if (beat_valid) begin
        assume (alloc_valid);
        assume (beat_close || beat_cells < PKT_CELLS_W'(PACKET_CELLS));
      end
    end
  end

  always_comb begin
    link[0].link_valid = beat_valid && open_valid;
    link[0].link_cell = open_last;
    link[0].link_next = alloc_cell;
    link[0].app_valid = append;
    link[0].app_queue = queue_of(beat_class);
    link[0].app_node = {1'b0, beat_head};
    link[0].app_mask = '0;
    link[0].app_marks = '0;
    link[0].app_desc = '0;
    link[0].app_desc.head = beat_head;
    link[0].app_desc.len = LEN_W'(beat_cells) << CELL_SHIFT;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_valid <= 1'b0;
    end else if (beat_valid) begin
      open_valid <= !beat_close;
      open_head  <= beat_head;
      open_last  <= alloc_cell;
      open_cells <= beat_cells;
    end
  end

  // Scheduler: pops of queues that hold a packet, two cycles apart, within the
  // committed-cell limit of 2x100G
  queue_t pick_queue;
  logic   last_pick;
  queue_t last_pick_queue;

  assign pick_queue = queue_of(pick_class);
  assign queue.pop_valid = pick_valid;
  assign queue.pop_queue = pick_queue;
  assign queue.pop_tier = TIER_DWRR;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_pick <= 1'b0;
    end else begin
      last_pick <= pick_valid;
    end
    last_pick_queue <= pick_queue;
  end

  always_comb begin
    egress.inflight = '0;
    if (last_pick) begin
      egress.inflight[last_pick_queue] = 1'b1;
    end
  end

  always_comb begin
    if (rst_n && pick_valid) begin
      assume (!queue.empty[pick_queue]);
      assume (!(last_pick && last_pick_queue == pick_queue));
      assume (9'(egress.committed[0]) + 9'(last_pick) < 9'(PICK_LIMIT));
    end
  end

  // Egress side: every address sent comes back once with its tag, one per cycle
  refs_t egress_refs[NUM_CELLS];
  tag_t  egress_tag [NUM_CELLS];
  logic  sent;

  assign sent = egr_valid != '0;
  assign rel_tag = egress_tag[return_cell];

  always_comb begin
    if (rst_n && return_valid) begin
      assume (egress_refs[return_cell] != '0);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < NUM_CELLS; index++) begin
      if (!rst_n) begin
        egress_refs[index] <= '0;
      end else begin
        egress_refs[index] <= egress_refs[index] + refs_t'(sent && egr_cell == cell_t'(index))
            - refs_t'(return_valid && return_cell == cell_t'(index));
      end
      if (sent && egr_cell == cell_t'(index)) begin
        egress_tag[index] <= egr_tag;
      end
    end
  end

  // Stages of the two symbolic cells, and the queue each one's packet went to
  stage_e stage      [2];
  queue_t stage_queue[2];

  for (genvar which = 0; which < 2; which++) begin : g_stage
    cell_t tracked;
    logic  beat_in;
    logic  linked_in;
    logic  emitted;
    logic  returned;
    logic  freed;

    assign tracked = (which == 0) ? watch_cell : ahead_cell;
    assign beat_in = beat_valid && alloc_cell == tracked;
    assign linked_in = append && (beat_in || open_valid && stage[which] == S_OPEN);
    assign emitted = sent && egr_cell == tracked;
    assign returned = return_valid && return_cell == tracked;
    assign freed = u_cell_pool.free_valid[0] && u_cell_pool.free_cell[0] == tracked
        || u_cell_pool.free_valid[1] && u_cell_pool.free_cell[1] == tracked;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stage[which] <= S_FREE;
      end else begin
        case (stage[which])
          S_FREE: begin
            if (linked_in) begin
              stage[which] <= S_QUEUED;
            end else if (beat_in) begin
              stage[which] <= S_OPEN;
            end
          end
          S_OPEN: begin
            if (linked_in) begin
              stage[which] <= S_QUEUED;
            end
          end
          S_QUEUED: begin
            if (emitted) begin
              stage[which] <= S_SENT;
            end
          end
          S_SENT: begin
            if (returned) begin
              stage[which] <= S_RETURNED;
            end
          end
          default: begin
            if (freed) begin
              stage[which] <= S_FREE;
            end
          end
        endcase
      end
      if (linked_in) begin
        stage_queue[which] <= link[0].app_queue;
      end
    end

`ifdef PROVE_ROUND_TRIP
    // Handed out only while free, sent once and only from its queue, freed only after
    // its release. The earlier packet's cell is the same kind of symbolic cell, so only
    // the tracked cell carries the assertions.
    always_comb begin
      if (rst_n && which == 0) begin
        a_alloc_free : assert (!beat_in || stage[which] == S_FREE);
        a_sent_queued : assert (!emitted || stage[which] == S_QUEUED);
        a_freed_returned : assert (!freed || stage[which] == S_RETURNED && !returned);
      end
    end
`endif
  end

  // The earlier packet's cell was still queued, in the same queue, when the tracked cell's
  // packet was appended, and it has not left yet
  logic ahead_waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead_waiting <= 1'b0;
    end else if (g_stage[0].linked_in) begin
      ahead_waiting <= stage[1] == S_QUEUED && stage_queue[1] == link[0].app_queue
          && !g_stage[1].linked_in && !g_stage[1].emitted;
    end else if (g_stage[1].emitted) begin
      ahead_waiting <= 1'b0;
    end
  end

`ifdef PROVE_ROUND_TRIP
  // A cell of a later packet in one queue never leaves ahead of the earlier packet
  always_comb begin
    if (rst_n && g_stage[0].emitted) begin
      a_order_kept : assert (!ahead_waiting);
    end
  end
`endif

`ifdef COVER
  // The tracked cell, second cell of a packet queued behind another, comes back
  logic watch_second;
  logic behind;

  always_ff @(posedge clk) begin
    if (g_stage[0].beat_in) begin
      watch_second <= open_valid;
    end
    if (!rst_n || stage[0] == S_FREE && !g_stage[0].linked_in) begin
      behind <= 1'b0;
    end else if (g_stage[0].linked_in) begin
      behind <= stage[1] == S_QUEUED && stage_queue[1] == link[0].app_queue && !g_stage[1].linked_in;
    end
  end

  always_comb begin
    if (rst_n) begin
      c_round_trip : cover (stage[0] == S_RETURNED && g_stage[0].freed);
      c_round_trip_behind :
      cover (stage[0] == S_RETURNED && g_stage[0].freed && behind && watch_second);
    end
  end
`endif

endmodule
