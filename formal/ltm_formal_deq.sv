// Proof harness of the queue link manager and the dequeue engine, with the cell pool's
// part played by the harness
module ltm_formal_deq
  import ltm_pkg::*;
(
    input logic clk,

    // Symbolic cell, held constant
    input cell_t watch_cell,

    // Ingress side
    input logic                   beat_valid,
    input cell_t                  beat_cell,
    input logic                   beat_close,
    input logic                   beat_fail,
    input logic                   beat_mcast,
    input logic                   beat_port,
    input logic                   beat_class,
    input logic [PKT_CELLS_W-1:0] beat_resv,
    input logic [  REPLICA_W-1:0] beat_id,

    // Second replica of a multicast packet
    input logic                 replica_go,
    input logic [REPLICA_W-1:0] replica_id,

    // Scheduler
    input logic pick_valid,
    input logic pick_port,
    input logic pick_class,
    input logic pick_maint,

    // Calendar, egress side and flush commands
    input logic       slot_valid_in,
    input logic       slot_port_in,
    input logic [1:0] credit_in,
    input logic [1:0] up_in,
    input logic       return_valid,
    input cell_t      return_cell,
    input logic       maint_take,
    input logic       flush_in,
    input logic       flush_port,
    input logic       flush_class
);

  localparam int unsigned USED_PORTS = 2;
  localparam int unsigned PICK_LIMIT = 4;
  localparam int unsigned STALL_BOUND = 3;
  // A released address can be in a beat again five cycles after its release
  localparam int unsigned REUSE_DELAY = 5;

  typedef logic [1:0] refs_t;
  typedef logic [2:0] delay_t;

  // Where the watched cell is
  typedef enum logic [1:0] {
    W_FREE = 2'd0,
    W_OPEN = 2'd1,
    W_CORE = 2'd2
  } where_e;

  // Progress of the watched cell's packet on one port
  typedef enum logic [1:0] {
    T_IDLE   = 2'd0,
    T_ACTIVE = 2'd1,
    T_DONE   = 2'd2
  } track_e;

  // Queues 0, 1, 8 and 9: classes 0 and 1 of ports 0 and 1
  function automatic queue_t queue_of(input logic port_bit, input logic class_bit);
    return {2'b00, port_bit, 2'b00, class_bit};
  endfunction

  // One reset cycle at the start
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  cell_t watch_held;

  always_ff @(posedge clk) begin
    watch_held <= watch_cell;
  end

  always_comb begin
    if (rst_n) begin
      assume (watch_cell == watch_held);
    end
  end

  ltm_link_if link[LANES] ();
  ltm_id_return_if id_return ();
  ltm_queue_if queue ();
  ltm_cell_link_if cell_link ();
  ltm_release_if maint_rel ();
  ltm_chain_if chain ();
  ltm_slot_if slot ();
  ltm_port_if port ();
  ltm_egress_if egress ();
  ltm_cfg_if cfg ();
  ltm_age_if age ();
  ltm_wd_if wd ();

  logic [NUM_PORTS-1:0] egr_valid;
  cell_t                egr_cell;
  logic                 egr_sop;
  logic                 egr_eop;
  logic [    LEN_W-1:0] egr_len;
  logic [  CLASS_W-1:0] egr_tc;
  logic                 egr_ce;
  tag_t                 egr_tag;

  // Units under proof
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
      .maint_rel(maint_rel.src),
      .chain    (chain.sink),
      .egress   (egress.deq),
      .port     (port.deq),
      .ret      (id_return.deq),
      .wd       (wd.deq),
      .cfg      (cfg.deq)
  );

  // Configuration and calendar
  assign cfg.mode = MODE_2X100G;
  assign cfg.flush_valid = flush_in;
  assign cfg.flush_queue = queue_of(flush_port, flush_class);
  assign cfg.stat_queue = '0;
  assign wd.storm = '0;
  assign port.up = {{(NUM_PORTS - USED_PORTS) {1'b0}}, up_in};
  assign slot.slot_valid = slot_valid_in;
  assign slot.slot_port = port_t'(slot_port_in);
  assign slot.credit_ok = {{(NUM_PORTS - USED_PORTS) {1'b0}}, credit_in};

  // Cells the harness may put into a packet: free, and five cycles past their last release
  // as the allocation port would hand them out
  logic   [  NUM_CELLS-1:0] usable;
  delay_t                   reuse_wait[NUM_CELLS];
  refs_t                    owed      [NUM_CELLS];

  // Ingress side: the open packet and a partial chain
  logic   [  NUM_CELLS-1:0] open_set;
  logic                     open_valid;
  cell_t                    open_head;
  cell_t                    open_last;
  logic   [PKT_CELLS_W-1:0] open_cells;
  logic                     chain_valid;
  cell_t                    chain_head;
  logic   [PKT_CELLS_W-1:0] chain_cells;

  logic                     extend;
  logic                     append;
  logic                     fail;
  logic   [PKT_CELLS_W-1:0] beat_cells;
  cell_t                    beat_head;
  logic   [  NUM_CELLS-1:0] beat_bit;
  logic                     maint_done;

  assign extend = beat_valid;
  assign append = beat_valid && beat_close;
  assign fail = beat_valid && beat_fail;
  assign beat_cells = open_valid ? open_cells + 1'b1 : PKT_CELLS_W'(1);
  assign beat_head = open_valid ? open_head : beat_cell;
  assign maint_done = maint_rel.valid && maint_rel.ready;

  // Whole cells, so the length takes no part in the search
  logic [LEN_W-1:0] beat_len;

  assign beat_len = LEN_W'(beat_cells) << CELL_SHIFT;
  assign maint_rel.ready = maint_take;

  always_comb begin
    beat_bit = '0;
    if (beat_valid) begin
      beat_bit[beat_cell] = 1'b1;
    end
  end

  // Ingress rules of the interface document
  always_comb begin
    if (rst_n) begin
      if (beat_valid) begin
        assume (usable[beat_cell]);
      end
      assume (!(beat_close && beat_fail));
      if (fail) begin
        assume (!chain_valid);
      end
      if (append) begin
        if (!beat_mcast) begin
          assume (beat_resv <= beat_cells);
        end
      end
    end
  end

`ifdef CHAIN_ORDER
  // Chain-order runs: unicast packets of at most CHAIN_LIMIT cells to ports that stay up,
  // and no maintenance work, so that a packet's later cell behind another packet of its
  // queue falls within the depth
  localparam int unsigned CHAIN_LIMIT = 2;

  always_comb begin
    if (rst_n) begin
      assume (!beat_fail && !beat_mcast && !replica_go && !pick_maint && !flush_in);
      assume (up_in == 2'b11);
      if (beat_valid) begin
        assume (beat_cells <= PKT_CELLS_W'(CHAIN_LIMIT));
      end
    end
  end
`endif

  // Appends to the queue link manager. A multicast packet is appended as two replicas,
  // on port 0 at its last beat and on port 1 in a later cycle, each under its own id.
  logic                 replica_valid;
  cell_t                replica_head;
  logic [    LEN_W-1:0] replica_len;
  logic                 replica_class;
  logic                 replica_append;
  logic [REPLICA_W-1:0] app_id;
  logic [NUM_REPLICAS-1:0] id_busy;

  assign replica_append = replica_valid && replica_go && !append;
  assign app_id = replica_append ? replica_id : beat_id;

  always_comb begin
    if (rst_n) begin
      if (append && beat_mcast) begin
        assume (!replica_valid && !id_busy[beat_id]);
      end
      if (replica_append) begin
        assume (!id_busy[replica_id]);
      end
    end
  end

  always_comb begin
    link[0].link_valid = extend && open_valid;
    link[0].link_cell  = open_last;
    link[0].link_next  = beat_cell;
    link[0].app_valid  = append || replica_append;
    link[0].app_mask   = '0;
    link[0].app_desc   = '0;
    if (replica_append) begin
      link[0].app_queue           = queue_of(1'b1, replica_class);
      link[0].app_node            = {1'b1, CELL_W'(replica_id)};
      link[0].app_desc.head       = replica_head;
      link[0].app_desc.len        = replica_len;
      link[0].app_desc.mcast      = 1'b1;
      link[0].app_desc.rcount_m1  = RCOUNT_W'(1);
    end else if (beat_mcast) begin
      link[0].app_queue           = queue_of(1'b0, beat_class);
      link[0].app_node            = {1'b1, CELL_W'(beat_id)};
      link[0].app_desc.head       = beat_head;
      link[0].app_desc.len        = beat_len;
      link[0].app_desc.mcast      = 1'b1;
      link[0].app_desc.rcount_m1  = RCOUNT_W'(1);
    end else begin
      link[0].app_queue           = queue_of(beat_port, beat_class);
      link[0].app_node            = {1'b0, beat_head};
      link[0].app_desc.head       = beat_head;
      link[0].app_desc.len        = beat_len;
      link[0].app_desc.resv_cells = beat_resv;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replica_valid <= 1'b0;
      id_busy       <= '0;
    end else begin
      if (append && beat_mcast) begin
        replica_valid <= 1'b1;
      end else if (replica_append) begin
        replica_valid <= 1'b0;
      end
      for (int unsigned id = 0; id < NUM_REPLICAS; id++) begin
        if (link[0].app_valid && link[0].app_node[NODE_W-1] && app_id == REPLICA_W'(id)) begin
          id_busy[id] <= 1'b1;
        end else if (id_return.valid && id_return.id == REPLICA_W'(id)) begin
          id_busy[id] <= 1'b0;
        end
      end
    end
    if (append && beat_mcast) begin
      replica_head  <= beat_head;
      replica_len   <= beat_len;
      replica_class <= beat_class;
    end
  end

  assign chain.valid = chain_valid;
  assign chain.head = chain_head;
  assign chain.cells = chain_cells;
  assign chain.tag = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_set    <= '0;
      open_valid  <= 1'b0;
      chain_valid <= 1'b0;
    end else begin
      if (append || fail) begin
        open_set <= '0;
      end else if (extend) begin
        open_set <= open_set | beat_bit;
      end

      if (extend) begin
        open_valid <= !(beat_close || beat_fail);
        open_head  <= beat_head;
        open_last  <= beat_cell;
        open_cells <= beat_cells;
      end

      if (fail) begin
        chain_valid <= 1'b1;
        chain_head  <= beat_head;
        chain_cells <= beat_cells;
      end else if (chain.ready) begin
        chain_valid <= 1'b0;
      end
    end
  end

  // Scheduler: pops of queues that hold a packet, two cycles apart, within the
  // committed-cell limit of 2x100G, and maintenance pops only with room in the walker
  queue_t pick_queue;
  logic   last_pick;
  logic   last_pick_emit;
  queue_t last_pick_queue;
  logic   last_pick_port;

  assign pick_queue = queue_of(pick_port, pick_class);
  assign queue.pop_valid = pick_valid;
  assign queue.pop_queue = pick_queue;
  assign queue.pop_tier = pick_maint ? TIER_MAINT : TIER_DWRR;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_pick      <= 1'b0;
      last_pick_emit <= 1'b0;
    end else begin
      last_pick      <= pick_valid;
      last_pick_emit <= pick_valid && !pick_maint;
    end
    last_pick_queue <= pick_queue;
    last_pick_port  <= pick_port;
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
      if (pick_maint) begin
        assume (egress.maint_room);
      end else begin
        assume (9'(egress.committed[pick_port]) + 9'(last_pick_emit && last_pick_port == pick_port)
                < 9'(PICK_LIMIT));
      end
    end
  end

  // Egress side: every address comes back once with its tag, at most one per cycle
  refs_t egress_refs[NUM_CELLS];
  tag_t  egress_tag [NUM_CELLS];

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
        egress_refs[index] <= egress_refs[index]
            + refs_t'(egr_valid != '0 && egr_cell == cell_t'(index))
            - refs_t'(return_valid && return_cell == cell_t'(index));
      end
      if (egr_valid != '0 && egr_cell == cell_t'(index)) begin
        egress_tag[index] <= egr_tag;
      end
    end
  end

  // Releases owed by each cell, from its packet's append to its last release
  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < NUM_CELLS; index++) begin
      logic entering;
      refs_t arrivals;
      entering = (append || fail) && (open_set[index] || beat_bit[index]);
      arrivals = refs_t'(return_valid && return_cell == cell_t'(index))
          + refs_t'(maint_done && maint_rel.ptr == cell_t'(index));
      if (!rst_n) begin
        usable[index]     <= 1'b1;
        owed[index]       <= '0;
        reuse_wait[index] <= '0;
      end else if (entering) begin
        usable[index] <= 1'b0;
        owed[index]   <= (append && beat_mcast) ? refs_t'(2) : refs_t'(1);
      end else if (beat_bit[index]) begin
        usable[index] <= 1'b0;
      end else if (owed[index] != '0 && arrivals != '0) begin
        owed[index] <= owed[index] - arrivals;
        if (owed[index] == arrivals) begin
          reuse_wait[index] <= delay_t'(REUSE_DELAY - 1);
        end
      end else if (!usable[index] && owed[index] == '0 && !open_set[index]) begin
        if (reuse_wait[index] == '0) begin
          usable[index] <= 1'b1;
        end else begin
          reuse_wait[index] <= reuse_wait[index] - 1'b1;
        end
      end
    end
  end

  // Shadow of the watched cell
  where_e                   where;
  refs_t                    watch_refs;
  refs_t                    watch_issued;
  logic   [PKT_CELLS_W-1:0] watch_index;
  cell_t                    watch_head;
  track_e                   track      [USED_PORTS];
  logic   [PKT_CELLS_W-1:0] track_index[USED_PORTS];

  logic                     watch_beat;
  logic                     watch_enters;
  logic                     watch_emit;
  logic                     watch_maint;

  assign watch_beat = beat_valid && beat_cell == watch_cell;
  assign watch_enters = (append || fail) && (open_set[watch_cell] || watch_beat);
  assign watch_emit = egr_valid != '0 && egr_cell == watch_cell;
  assign watch_maint = maint_done && maint_rel.ptr == watch_cell;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      where <= W_FREE;
    end else if (watch_enters) begin
      where <= W_CORE;
    end else if (watch_beat) begin
      where <= W_OPEN;
    end else if (where == W_CORE && owed[watch_cell] == '0) begin
      where <= W_FREE;
    end

    if (watch_beat) begin
      watch_index <= open_valid ? open_cells : '0;
      watch_head  <= beat_head;
    end
    if (watch_enters) begin
      watch_refs   <= (append && beat_mcast) ? refs_t'(2) : refs_t'(1);
      watch_issued <= '0;
    end else begin
      watch_issued <= watch_issued + refs_t'(watch_emit) + refs_t'(watch_maint);
    end
  end
  // The watched cell's packet on each port: the cell must leave exactly at its place
  // in the chain. A hand-off to maintenance ends the packet on that port.
  for (genvar p = 0; p < USED_PORTS; p++) begin : g_track
    logic sent;
    logic starts;

    assign sent = egr_valid[p];
    assign starts = sent && egr_sop && egr_cell == watch_head && where == W_CORE
        && track[p] == T_IDLE;

    always_ff @(posedge clk) begin
      if (!rst_n || watch_enters) begin
        track[p] <= T_IDLE;
      end else if (track[p] == T_ACTIVE && u_dequeue.hand_off[p]) begin
        track[p] <= T_DONE;
      end else if (starts) begin
        track[p] <= (watch_index == '0) ? T_DONE : T_ACTIVE;
        track_index[p] <= PKT_CELLS_W'(1);
      end else if (track[p] == T_ACTIVE && sent) begin
        track[p] <= (track_index[p] == watch_index) ? T_DONE : T_ACTIVE;
        track_index[p] <= track_index[p] + 1'b1;
      end
    end

`ifdef COVER
    // Packets of each class that have left this port
    logic [1:0] class_sent;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        class_sent <= '0;
      end else if (sent && egr_eop) begin
        class_sent[egr_tc[0]] <= 1'b1;
      end
    end

    always_comb begin
      if (rst_n) begin
        c_later_behind : cover (sent && watch_emit && watch_index != '0 && class_sent[egr_tc[0]]);
      end
    end
`endif

`ifdef PROVE_CONSERVATION
    always_comb begin
      if (rst_n && starts && watch_index == '0) begin
        a_head_in_place : assert (egr_cell == watch_cell);
      end
      if (rst_n && track[p] == T_ACTIVE && sent && !egr_sop) begin
        a_cell_in_place : assert ((track_index[p] == watch_index) == (egr_cell == watch_cell));
      end
      if (rst_n && sent && egr_cell == watch_cell) begin
        a_cell_tracked : assert (starts || track[p] == T_ACTIVE);
      end
    end
`endif
  end

`ifdef PROVE_CONSERVATION
  // A cell leaves only as often as its packet's replicas, and only while it is queued
  always_comb begin
    if (rst_n) begin
      a_emit_owned : assert (!watch_emit || (where == W_CORE && watch_issued < watch_refs));
      a_maint_owned : assert (!watch_maint || where == W_CORE);
      a_issue_bound : assert (where != W_CORE
          || 3'(watch_issued) + 3'(watch_emit) + 3'(watch_maint) <= 3'(watch_refs));
    end
  end
`endif

`ifdef COVER
  always_comb begin
    if (rst_n) begin
      c_sent : cover (watch_emit);
      c_sent_later_cell : cover (watch_emit && watch_index != '0);
      c_sent_replica : cover (watch_emit && watch_refs == refs_t'(2));
      c_walked : cover (watch_maint);
    end
  end
`endif

`ifdef PROVE_PROGRESS
  // A port that is up, holds committed cells and gets its slot with credit sends a cell
  // within STALL_BOUND such slots
  for (genvar p = 0; p < USED_PORTS; p++) begin : g_stall
    logic [1:0] stall;
    logic       offered;

    assign offered = slot.slot_valid && slot.slot_port == port_t'(p) && slot.credit_ok[p]
        && port.up[p] && egress.committed[p] != '0;

    always_ff @(posedge clk) begin
      if (!rst_n || !offered || egr_valid[p]) begin
        stall <= '0;
      end else if (stall != '1) begin
        stall <= stall + 1'b1;
      end
    end

    always_comb begin
      if (rst_n) begin
        a_stall_bound : assert (!(offered && !egr_valid[p] && stall == 2'(STALL_BOUND - 1)));
      end
    end
  end
`endif

endmodule
