// Proof harness of a cell's way through the two-lane build: cell pool, both queue link
// managers and both dequeue engines
module ltm_formal_path_two
  import ltm_pkg::*;
(
    input logic clk,

    // Symbolic cells, held constant: the tracked cell and a cell of an earlier packet
    input cell_t watch_cell,
    input cell_t ahead_cell,

    // Ingress side, one beat per allocated cell on each lane, unicast packets of up to
    // two cells to port 0 (half 0) or port 1 (half 1)
    input logic [1:0] beat_valid,
    input logic [1:0] beat_close,
    input logic [1:0] beat_port,
    input logic [1:0] beat_class,

    // Scheduler of each half and the egress side's returns on each release port
    input logic  [1:0] pick_valid,
    input logic  [1:0] pick_class,
    input logic  [1:0] return_valid,
    input cell_t [1:0] return_cell
);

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

  // Queues 0, 1, 8 and 9: classes 0 and 1 of ports 0 and 1, one port in each half
  function automatic queue_t queue_of(input logic port_bit, input logic class_bit);
    return {2'b00, port_bit, 2'b00, class_bit};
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
  ltm_cfg_if cfg[HALVES] ();
  ltm_cfg_if pool_cfg ();
  ltm_link_if link[LANES] ();
  ltm_id_return_if id_return[HALVES] ();
  ltm_queue_if queue[HALVES] ();
  ltm_cell_link_if cell_link[HALVES] ();
  ltm_chain_if chain[HALVES] ();
  ltm_slot_if slot[HALVES] ();
  ltm_port_if port[HALVES] ();
  ltm_egress_if egress[HALVES] ();
  ltm_age_if age[HALVES] ();
  ltm_wd_if wd ();

  logic  [LANES-1:0] alloc_valid;
  cell_t [LANES-1:0] alloc_cell;
  tag_t  [LANES-1:0] rel_tag;

  // Each half's egress view
  logic  [1:0] sent;
  cell_t       sent_cell[2];
  tag_t        sent_tag [2];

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
      .cfg        (pool_cfg.pool)
  );

  assign pool_cfg.mode = MODE_2X100G;
  assign wd.storm = '0;

  // No drops, flushes, partial chains or maintenance pops
  for (genvar l = 0; l < LANES; l++) begin : g_drop
    assign drop_rel[l].valid = 1'b0;
    assign drop_rel[l].ptr = '0;
    assign drop_rel[l].tag = '0;
    assign drop_rel[l].charged = 1'b0;
  end

  // Scheduler: pops of queues that hold a packet, two cycles apart, within the
  // committed-cell limit of 2x100G
  queue_t pick_queue[2];
  logic   [1:0] last_pick;
  queue_t last_pick_queue[2];

  for (genvar h = 0; h < HALVES; h++) begin : g_half
    logic [NUM_PORTS-1:0] egr_valid;
    logic                 egr_sop;
    logic                 egr_eop;
    logic [    LEN_W-1:0] egr_len;
    logic [  CLASS_W-1:0] egr_tc;
    logic                 egr_ce;

    ltm_queue_link #(
        .HALF(h)
    ) u_queue_link (
        .clk      (clk),
        .rst_n    (rst_n),
        .link     (link),
        .queue    (queue[h].qlink),
        .cell_link(cell_link[h].qlink),
        .port     (port[h].qlink),
        .age      (age[h].qlink),
        .cfg      (cfg[h].qlink)
    );

    ltm_dequeue #(
        .HALF(h)
    ) u_dequeue (
        .clk      (clk),
        .rst_n    (rst_n),
        .egr_valid(egr_valid),
        .egr_cell (sent_cell[h]),
        .egr_sop  (egr_sop),
        .egr_eop  (egr_eop),
        .egr_len  (egr_len),
        .egr_tc   (egr_tc),
        .egr_ce   (egr_ce),
        .egr_tag  (sent_tag[h]),
        .slot     (slot[h].deq),
        .queue    (queue[h].deq),
        .cell_link(cell_link[h].walker),
        .maint_rel(maint_rel[h]),
        .chain    (chain[h].sink),
        .egress   (egress[h].deq),
        .port     (port[h].deq),
        .ret      (id_return[h].deq),
        .wd       (wd.deq),
        .cfg      (cfg[h].deq)
    );

    assign sent[h] = egr_valid != '0;

    assign chain[h].valid = 1'b0;
    assign chain[h].head = '0;
    assign chain[h].cells = '0;
    assign chain[h].tag = '0;
    assign cfg[h].mode = MODE_2X100G;
    assign cfg[h].flush_valid = 1'b0;
    assign cfg[h].flush_queue = '0;
    assign cfg[h].stat_queue = '0;
    assign port[h].up = NUM_PORTS'(2'b11);

    // Port h gets a slot with credit in every cycle
    assign slot[h].slot_valid = 1'b1;
    assign slot[h].slot_port = port_t'(h);
    assign slot[h].credit_ok = NUM_PORTS'(2'b11);

    assign pick_queue[h] = queue_of(1'(h), pick_class[h]);
    assign queue[h].pop_valid = pick_valid[h];
    assign queue[h].pop_queue = pick_queue[h];
    assign queue[h].pop_tier = TIER_DWRR;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        last_pick[h] <= 1'b0;
      end else begin
        last_pick[h] <= pick_valid[h];
      end
      last_pick_queue[h] <= pick_queue[h];
    end

    always_comb begin
      egress[h].inflight = '0;
      if (last_pick[h]) begin
        egress[h].inflight[last_pick_queue[h]] = 1'b1;
      end
    end

    always_comb begin
      if (rst_n && pick_valid[h]) begin
        assume (!queue[h].empty[pick_queue[h]]);
        assume (!(last_pick[h] && last_pick_queue[h] == pick_queue[h]));
        assume (9'(egress[h].committed[h]) + 9'(last_pick[h]) < 9'(PICK_LIMIT));
      end
    end
  end

  // Open packet of each lane
  logic  [           1:0] open_valid;
  cell_t                  open_head [2];
  cell_t                  open_last [2];
  logic  [PKT_CELLS_W-1:0] open_cells[2];
  logic  [           1:0] append;
  cell_t                  beat_head [2];
  logic  [PKT_CELLS_W-1:0] beat_cells[2];
  queue_t                 beat_queue[2];

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign append[l] = beat_valid[l] && beat_close[l];
    assign beat_head[l] = open_valid[l] ? open_head[l] : alloc_cell[l];
    assign beat_cells[l] = open_valid[l] ? open_cells[l] + 1'b1 : PKT_CELLS_W'(1);
    assign beat_queue[l] = queue_of(beat_port[l], beat_class[l]);

    always_comb begin
      if (rst_n) begin
        if (beat_valid[l]) begin
          assume (alloc_valid[l]);
          assume (beat_close[l] || beat_cells[l] < PKT_CELLS_W'(PACKET_CELLS));
        end
      end
    end

    // With packets of two cells at most, the one link write of a packet comes with its
    // append, so it goes to the half of the queue named there
    always_comb begin
      link[l].link_valid = beat_valid[l] && open_valid[l];
      link[l].link_cell = open_last[l];
      link[l].link_next = alloc_cell[l];
      link[l].link_halves = HALVES'(1) << beat_port[l];
      link[l].app_valid = append[l];
      link[l].app_queue = beat_queue[l];
      link[l].app_node = {1'b0, beat_head[l]};
      link[l].app_mask = '0;
      link[l].app_marks = '0;
      link[l].app_desc = '0;
      link[l].app_desc.head = beat_head[l];
      link[l].app_desc.len = LEN_W'(beat_cells[l]) << CELL_SHIFT;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        open_valid[l] <= 1'b0;
      end else if (beat_valid[l]) begin
        open_valid[l] <= !beat_close[l];
        open_head[l]  <= beat_head[l];
        open_last[l]  <= alloc_cell[l];
        open_cells[l] <= beat_cells[l];
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (watch_cell == watch_held && ahead_cell == ahead_held);
    end
  end

  // Egress side: every address sent comes back once with its tag, on either release port,
  // one per port and cycle
  refs_t egress_refs[NUM_CELLS];
  tag_t  egress_tag [NUM_CELLS];

  for (genvar l = 0; l < LANES; l++) begin : g_return
    assign rel_tag[l] = egress_tag[return_cell[l]];

    always_comb begin
      if (rst_n && return_valid[l]) begin
        assume (egress_refs[return_cell[l]] != '0);
      end
    end
  end

  always_comb begin
    if (rst_n && return_valid == 2'b11) begin
      assume (return_cell[0] != return_cell[1] || egress_refs[return_cell[0]] == refs_t'(2));
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < NUM_CELLS; index++) begin
      if (!rst_n) begin
        egress_refs[index] <= '0;
      end else begin
        egress_refs[index] <= egress_refs[index]
            + refs_t'(sent[0] && sent_cell[0] == cell_t'(index))
            + refs_t'(sent[1] && sent_cell[1] == cell_t'(index))
            - refs_t'(return_valid[0] && return_cell[0] == cell_t'(index))
            - refs_t'(return_valid[1] && return_cell[1] == cell_t'(index));
      end
      if (sent[0] && sent_cell[0] == cell_t'(index)) begin
        egress_tag[index] <= sent_tag[0];
      end else if (sent[1] && sent_cell[1] == cell_t'(index)) begin
        egress_tag[index] <= sent_tag[1];
      end
    end
  end

  // Stages of the two symbolic cells, the queue each one's packet went to, and the lane
  // and half it took
  stage_e stage      [2];
  queue_t stage_queue[2];
  lane_t  stage_lane [2];
  half_t  stage_half [2];

  for (genvar which = 0; which < 2; which++) begin : g_stage
    cell_t       tracked;
    logic  [1:0] beat_on;
    logic        beat_in;
    logic  [1:0] linked_on;
    logic        linked_in;
    logic  [1:0] emitted_on;
    logic        emitted;
    logic        returned;
    logic        freed;

    assign tracked = (which == 0) ? watch_cell : ahead_cell;

    for (genvar l = 0; l < LANES; l++) begin : g_on
      assign beat_on[l] = beat_valid[l] && alloc_cell[l] == tracked;
      assign linked_on[l] = append[l] && (beat_on[l] || open_valid[l] && stage[which] == S_OPEN
          && stage_lane[which] == lane_t'(l));
      assign emitted_on[l] = sent[l] && sent_cell[l] == tracked;
    end

    assign beat_in = |beat_on;
    assign linked_in = |linked_on;
    assign emitted = |emitted_on;
    assign returned = return_valid[0] && return_cell[0] == tracked
        || return_valid[1] && return_cell[1] == tracked;

    always_comb begin
      freed = 1'b0;
      for (int unsigned port_index = 0; port_index < REL_PORTS; port_index++) begin
        freed |= u_cell_pool.free_valid[port_index]
            && u_cell_pool.free_cell[port_index] == tracked;
      end
    end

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
      if (beat_in) begin
        stage_lane[which] <= lane_t'(beat_on[1]);
      end
      if (linked_in) begin
        stage_queue[which] <= linked_on[1] ? beat_queue[1] : beat_queue[0];
      end
      if (emitted) begin
        stage_half[which] <= half_t'(emitted_on[1]);
      end
    end

`ifdef PROVE_ROUND_TRIP
    // Handed out only while free and on one lane, sent once, from its queue's half and
    // only while queued, freed only after its release
    always_comb begin
      if (rst_n && which == 0) begin
        a_alloc_free : assert (!beat_in || stage[which] == S_FREE && beat_on != 2'b11);
        a_sent_queued : assert (!emitted || stage[which] == S_QUEUED && emitted_on != 2'b11);
        a_sent_half : assert (!emitted
            || half_t'(emitted_on[1]) == half_of_queue(stage_queue[which]));
        a_freed_returned : assert (!freed || stage[which] == S_RETURNED && !returned);
      end
    end
`endif
  end

  // The earlier packet's cell was still queued, in the same queue, when the tracked
  // cell's packet was appended (or appended on lane 0 in that cycle, with the tracked
  // packet on lane 1), and it has not left yet
  logic ahead_waiting;
  logic ahead_same_cycle;

  assign ahead_same_cycle = g_stage[0].linked_on[1] && g_stage[1].linked_on[0]
      && beat_queue[0] == beat_queue[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead_waiting <= 1'b0;
    end else if (g_stage[0].linked_in) begin
      ahead_waiting <= stage[1] == S_QUEUED && !g_stage[1].linked_in && !g_stage[1].emitted
          && stage_queue[1] == (g_stage[0].linked_on[1] ? beat_queue[1] : beat_queue[0])
          || ahead_same_cycle;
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
  // The tracked cell comes back through each lane and each half, and is sent and comes
  // back behind an earlier packet of the other lane in its queue
  logic behind_other;

  always_ff @(posedge clk) begin
    if (!rst_n || stage[0] == S_FREE && !g_stage[0].linked_in) begin
      behind_other <= 1'b0;
    end else if (g_stage[0].linked_in) begin
      behind_other <= (ahead_same_cycle || stage[1] == S_QUEUED && !g_stage[1].linked_in
          && stage_queue[1] == (g_stage[0].linked_on[1] ? beat_queue[1] : beat_queue[0]))
          && stage_lane[1] != lane_t'(g_stage[0].linked_on[1]);
    end
  end

  logic back;

  assign back = stage[0] == S_RETURNED && g_stage[0].freed;

  always_comb begin
    if (rst_n) begin
      c_lane0 : cover (back && stage_lane[0] == 1'b0);
      c_lane1 : cover (back && stage_lane[0] == 1'b1);
      c_half0 : cover (back && stage_half[0] == 1'b0);
      c_half1 : cover (back && stage_half[0] == 1'b1);
      c_sent_behind_other : cover (g_stage[0].emitted && behind_other);
      c_behind_other : cover (back && behind_other);
    end
  end
`endif

endmodule
