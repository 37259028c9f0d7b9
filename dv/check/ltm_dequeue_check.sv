// Emission rules and per-packet cell accounting of the dequeue engine
module ltm_dequeue_check
  import ltm_pkg::*;
#(
    parameter int unsigned HALF = 0,
    parameter int unsigned COMMIT_W = 8,
    parameter int unsigned STARVE_LIMIT = 7
) (
    input logic clk,
    input logic rst_n,

    // Egress
    input logic  [NUM_PORTS-1:0] egr_valid,
    input cell_t                 egr_cell,
    input logic                  egr_sop,
    input logic                  egr_eop,
    input logic  [    LEN_W-1:0] egr_len,
    input logic  [  CLASS_W-1:0] egr_tc,
    input logic                  egr_ce,
    input tag_t                  egr_tag,

    // Calendar and port state
    input logic                  slot_valid,
    input port_t                 slot_port,
    input logic  [NUM_PORTS-1:0] credit_ok,
    input logic                  emit_valid,
    input port_t                 emit_port,
    input logic  [NUM_PORTS-1:0] up,
    input logic  [NUM_PORTS-1:0] deq_idle,

    // Popped descriptors and queue state
    input logic                    done_valid,
    input queue_t                  done_queue,
    input desc_t                   done_desc,
    input tier_e                   done_tier,
    input logic   [NUM_QUEUES-1:0] empty,
    input logic   [NUM_QUEUES-1:0] inflight,
    input logic   [NUM_QUEUES-1:0] drain,
    input logic   [  COMMIT_W-1:0] committed [NUM_PORTS],

    // Cell-link read port
    input logic  rd_valid,
    input cell_t rd_cell,
    input cell_t rd_next,

    // Internal release port
    input logic  rel_valid,
    input logic  rel_ready,
    input cell_t rel_ptr,
    input tag_t  rel_tag,
    input logic  rel_charged,

    // Partial chains
    input logic                    chain_valid,
    input logic                    chain_ready,
    input cell_t                   chain_head,
    input logic  [PKT_CELLS_W-1:0] chain_cells,
    input tag_t                    chain_tag,

    // Flush
    input logic                    flush_valid,
    input queue_t                  flush_queue,
    input logic   [NUM_QUEUES-1:0] flush_done,

    // Inside the engine
    input logic [HALF_PORTS-1:0] half_hand_off,
    input logic                  take_chain,
    input logic                  maint_want,
    input logic                  maint_grant,
    input logic                  work_room,
    input logic                  drain_room
);

  localparam int PORT_RING = 8;
  localparam int WORK_RING = 16;

  // Ports and queues of this half: port p belongs to half p mod HALVES
  function automatic logic own_port(input port_t port);
    return 32'(port) % HALVES == HALF;
  endfunction

  function automatic logic [NUM_PORTS-1:0] own_ports();
    logic [NUM_PORTS-1:0] ports;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      ports[p] = own_port(port_t'(p));
    end
    return ports;
  endfunction

  function automatic logic [NUM_QUEUES-1:0] own_queues();
    logic [NUM_QUEUES-1:0] queues;
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      queues[q] = own_port(port_of_queue(queue_t'(q)));
    end
    return queues;
  endfunction

  // Hand-offs by port number, the engine numbers them within the half
  logic [NUM_PORTS-1:0] hand_off;

  always_comb begin
    hand_off = '0;
    for (int unsigned i = 0; i < HALF_PORTS; i++) begin
      hand_off[i*HALVES+HALF] = half_hand_off[i];
    end
  end

  typedef struct packed {
    cell_t                  head;
    logic [PKT_CELLS_W-1:0] cells;
    logic [PKT_CELLS_W-1:0] resv_cells;
    logic [LEN_W-1:0]       len;
    logic [CLASS_W-1:0]     tc;
    logic                   ce;
    tag_t                   tag;
  } packet_t;

  typedef struct packed {
    cell_t                  first;
    logic [PKT_CELLS_W-1:0] cells;
    logic [PKT_CELLS_W-1:0] resv_cells;
    tag_t                   tag;
    logic                   charged;
    logic                   tracked;
    queue_t                 owner;
  } item_t;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // We keep our own record of every descriptor and work item and check each
  // cell that leaves against it, so a cell that goes twice or never is caught.

  // Descriptors per port, oldest first
  packet_t                  port_ring      [ NUM_PORTS] [PORT_RING];
  int                       port_rd        [ NUM_PORTS];
  int                       port_count     [ NUM_PORTS];
  int                       port_sent      [ NUM_PORTS];
  cell_t                    port_next      [ NUM_PORTS];
  logic    [ NUM_PORTS-1:0] port_link_wait;
  int                       port_committed [ NUM_PORTS];

  // Work items of the maintenance walker, oldest first
  item_t                    work_ring      [ WORK_RING];
  int                       work_rd;
  int                       work_count;
  int                       work_released;
  cell_t                    work_cur;
  cell_t                    work_succ;
  logic                     work_link_wait;
  logic                     work_link_read;
  int                       queue_items    [NUM_QUEUES];
  int                       port_items     [ NUM_PORTS];

  // Partial chain accepted but not yet queued
  item_t                    chain_record;
  logic                     chain_recorded;

  // Flush and read port bookkeeping
  logic    [NUM_QUEUES-1:0] flush_model;
  int                       maint_wait;

  // Expected values for the cell about to leave each port
  packet_t                  front          [ NUM_PORTS];
  cell_t                    front_cell     [ NUM_PORTS];
  item_t                    work_front;
  cell_t                    work_cell;
  logic                     port_read;
  logic                     maint_pop;
  logic                     accept;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      front[p]      = port_ring[p][port_rd[p]];
      front_cell[p] = (port_sent[p] == 0) ? front[p].head : port_next[p];
    end
    work_front = work_ring[work_rd];
    work_cell  = (work_released == 0) ? work_front.first : work_cur;
  end

  assign port_read = (egr_valid != '0) && !egr_eop;
  assign maint_pop = done_valid && maint_tier(done_tier);
  assign accept = rel_valid && rel_ready;

  function automatic packet_t packet_of_done();
    packet_t packet;
    packet               = '0;
    packet.head          = done_desc.head;
    packet.cells         = cells_of_len(done_desc.len);
    packet.resv_cells    = done_desc.resv_cells;
    packet.len           = done_desc.len;
    packet.tc            = done_queue[CLASS_W-1:0];
    packet.ce            = done_desc.ce;
    packet.tag.mcast     = done_desc.mcast;
    packet.tag.rcount_m1 = done_desc.rcount_m1;
    packet.tag.src_port  = done_desc.src_port;
    packet.tag.pri       = done_desc.pri;
    return packet;
  endfunction

  // Model of ports and walker
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        port_rd[p]        <= 0;
        port_count[p]     <= 0;
        port_sent[p]      <= 0;
        port_committed[p] <= 0;
        port_items[p]     <= 0;
      end
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        queue_items[q] <= 0;
      end
      port_link_wait <= '0;
      work_rd        <= 0;
      work_count     <= 0;
      work_released  <= 0;
      work_link_wait <= 1'b0;
      work_link_read <= 1'b0;
      chain_recorded <= 1'b0;
      flush_model    <= '0;
      maint_wait     <= 0;
    end else begin
      automatic int work_add = 0;
      automatic int work_sub = 0;
      automatic item_t new_item = '0;
      automatic logic new_valid = 1'b0;
      automatic int work_owner_add[NUM_QUEUES] = '{default: 0};
      automatic int work_owner_sub[NUM_QUEUES] = '{default: 0};

      // Ports
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        automatic int add = 0;
        automatic int sub = 0;
        automatic int left = int'(front[p].cells) - port_sent[p];
        automatic int delta = 0;

        if (port_link_wait[p]) begin
          port_next[p] <= rd_next;
        end
        port_link_wait[p] <= 1'b0;

        if (egr_valid[p]) begin
          delta = delta - 1;
          if (egr_eop) begin
            port_sent[p] <= 0;
            sub = 1;
          end else begin
            port_sent[p] <= port_sent[p] + 1;
            port_link_wait[p] <= 1'b1;
          end
        end

        if (hand_off[p]) begin
          new_valid = 1'b1;
          new_item.first = front_cell[p];
          new_item.cells = PKT_CELLS_W'(unsigned'(left));
          new_item.resv_cells    = (int'(front[p].resv_cells) > port_sent[p]) ?
              PKT_CELLS_W'(unsigned'(int'(front[p].resv_cells) - port_sent[p])) : '0;
          new_item.tag = front[p].tag;
          new_item.charged = 1'b1;
          new_item.tracked = 1'b1;
          new_item.owner = {port_t'(p), front[p].tc};
          delta = delta - left;
          port_sent[p] <= 0;
          sub = 1;
        end

        if (done_valid && !maint_pop && port_of_queue(done_queue) == port_t'(p)) begin
          port_ring[p][(port_rd[p]+port_count[p])%PORT_RING] <= packet_of_done();
          delta = delta + int'(cells_of_len(done_desc.len));
          add   = 1;
        end

        if (sub != 0) begin
          port_rd[p] <= (port_rd[p] + 1) % PORT_RING;
        end
        port_count[p] <= port_count[p] + add - sub;
        port_committed[p] <= port_committed[p] + delta;
      end

      // Chains wait in one record until queued
      if (chain_valid && chain_ready) begin
        chain_recorded     <= 1'b1;
        chain_record       <= '0;
        chain_record.first <= chain_head;
        chain_record.cells <= chain_cells;
        chain_record.tag   <= chain_tag;
      end else if (take_chain) begin
        chain_recorded <= 1'b0;
      end

      // Work queue pushes
      if (maint_pop) begin
        new_valid              = 1'b1;
        new_item               = '0;
        new_item.first         = done_desc.head;
        new_item.cells         = cells_of_len(done_desc.len);
        new_item.resv_cells    = done_desc.resv_cells;
        new_item.tag.mcast     = done_desc.mcast;
        new_item.tag.rcount_m1 = done_desc.rcount_m1;
        new_item.tag.src_port  = done_desc.src_port;
        new_item.tag.pri       = done_desc.pri;
        new_item.charged       = 1'b1;
        new_item.tracked       = 1'b1;
        new_item.owner         = done_queue;
      end else if (take_chain) begin
        new_valid = 1'b1;
        new_item  = chain_record;
      end

      if (new_valid) begin
        work_ring[(work_rd+work_count)%WORK_RING] <= new_item;
        work_add = 1;
      end

      // Walker reads and releases
      if (work_link_wait) begin
        work_succ <= rd_next;
      end
      work_link_wait <= rd_valid && !port_read;
      if (rd_valid && !port_read) begin
        work_link_read <= 1'b1;
      end

      if (accept) begin
        work_link_read <= 1'b0;
        if (work_released + 1 == int'(work_front.cells)) begin
          work_released <= 0;
          work_rd       <= (work_rd + 1) % WORK_RING;
          work_sub = 1;
        end else begin
          work_released <= work_released + 1;
          work_cur      <= work_link_wait ? rd_next : work_succ;
        end
      end
      work_count <= work_count + work_add - work_sub;

      // Items per queue and per port
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        if (new_valid && new_item.tracked && new_item.owner == queue_t'(q)) begin
          work_owner_add[q] = 1;
        end
        if (work_sub != 0 && work_front.tracked && work_front.owner == queue_t'(q)) begin
          work_owner_sub[q] = 1;
        end
        queue_items[q] <= queue_items[q] + work_owner_add[q] - work_owner_sub[q];
      end
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        automatic int add = 0;
        automatic int sub = 0;
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          add = add + work_owner_add[p*NUM_CLASSES+c];
          sub = sub + work_owner_sub[p*NUM_CLASSES+c];
        end
        port_items[p] <= port_items[p] + add - sub;
      end

      // Flushes
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        if (flush_valid && flush_queue == queue_t'(q) && own_queues() [q]) begin
          flush_model[q] <= 1'b1;
        end else if (empty[q] && !inflight[q] && queue_items[q] == 0
                     && !(maint_pop && done_queue == queue_t'(q))) begin
          flush_model[q] <= 1'b0;
        end
      end

      // Cycles the maintenance walker has waited for the read port
      maint_wait <= (maint_want && !maint_grant) ? maint_wait + 1 : 0;
    end
  end

  // Emission rules, at most one cell of the half per cycle
  a_egress_one_hot :
  assert property ($onehot0(egr_valid));
  a_egress_own_half :
  assert property ((egr_valid & ~own_ports()) == '0);
  a_emit_in_slot :
  assert property (egr_valid != '0 |-> slot_valid && egr_valid[slot_port]);
  a_emit_with_credit :
  assert property (egr_valid != '0 |-> credit_ok[slot_port]);
  a_emit_port_up :
  assert property ((egr_valid & ~up) == '0);
  a_emit_report :
  assert property (emit_valid == (egr_valid != '0));
  a_emit_report_port :
  assert property (emit_valid |-> emit_port == slot_port);

  // Emitted cell against the port's oldest descriptor
  a_emit_known :
  assert property (egr_valid != '0 |-> port_count[slot_port] != 0 && !port_link_wait[slot_port]);
  a_emit_cell :
  assert property (egr_valid != '0 |-> egr_cell == front_cell[slot_port]);
  a_emit_sop :
  assert property (egr_valid != '0 |-> egr_sop == (port_sent[slot_port] == 0));
  a_emit_eop :
  assert property (egr_valid != '0 |->
      egr_eop == (port_sent[slot_port] + 1 == int'(front[slot_port].cells)));
  a_emit_fields :
  assert property (egr_valid != '0 |-> egr_len == front[slot_port].len
      && egr_tc == front[slot_port].tc && egr_ce == front[slot_port].ce);
  a_emit_tag :
  assert property (egr_valid != '0 |-> egr_tag.mcast == front[slot_port].tag.mcast
      && egr_tag.rcount_m1 == front[slot_port].tag.rcount_m1
      && egr_tag.src_port == front[slot_port].tag.src_port
      && egr_tag.pri == front[slot_port].tag.pri);
  a_emit_resv :
  assert property (egr_valid != '0 |->
      egr_tag.resv == (port_sent[slot_port] < int'(front[slot_port].resv_cells)));
  a_emit_reads_link :
  assert property (port_read |-> rd_valid && rd_cell == egr_cell);

  // Committed cells, a full descriptor FIFO may read as saturated
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_committed :
    assert property (committed[p] == '1 || int'(committed[p]) == port_committed[p]);
    a_hand_off_down :
    assert property (hand_off[p] |-> !up[p] && port_count[p] != 0 && !port_link_wait[p]);
    a_deq_idle :
    assert property (deq_idle[p] == (port_count[p] == 0 && port_items[p] == 0
        && !(done_valid && port_of_queue(
        done_queue
    ) == port_t'(p))));
  end

  // Popped descriptors
  a_done_known :
  assert property (done_valid |-> !$isunknown({done_queue, done_desc, done_tier}));
  a_done_own_half :
  assert property (done_valid |-> own_port(port_of_queue(done_queue)));
  a_done_length :
  assert property (done_valid |-> done_desc.len != '0 && done_desc.len <= LEN_W'(MAX_PKT_BYTES));
  a_done_resv :
  assert property (done_valid |-> done_desc.resv_cells <= cells_of_len(done_desc.len));
  a_port_ring_room :
  assert property (done_valid && !maint_pop |-> port_count[port_of_queue(done_queue)] < PORT_RING);

  // Work queue
  a_one_work_push :
  assert property ($onehot0({maint_pop, take_chain, hand_off}));
  a_maint_pop_room :
  assert property (maint_pop |-> work_room);
  a_drain_room :
  assert property (drain != '0 |-> drain_room);
  a_drain_own_half :
  assert property ((drain & ~own_queues()) == '0);
  a_chain_cells :
  assert property (chain_valid |-> chain_cells != '0 && chain_cells <= PKT_CELLS_W'(MAX_PKT_CELLS));
  a_chain_record :
  assert property (chain_valid && chain_ready |-> !chain_recorded);
  a_take_chain :
  assert property (take_chain |-> chain_recorded);
  a_work_ring_room :
  assert property (work_count < WORK_RING);
  a_maint_read_share :
  assert property (maint_wait <= int'(STARVE_LIMIT));

  // Released cells against the walker's oldest item
  a_release_known :
  assert property (rel_valid |-> work_count != 0);
  a_release_cell :
  assert property (rel_valid |-> rel_ptr == work_cell);
  a_release_charged :
  assert property (rel_valid |-> rel_charged == work_front.charged);
  a_release_tag :
  assert property (rel_valid |-> rel_tag.mcast == work_front.tag.mcast
      && rel_tag.rcount_m1 == work_front.tag.rcount_m1
      && rel_tag.src_port == work_front.tag.src_port && rel_tag.pri == work_front.tag.pri);
  a_release_resv :
  assert property (rel_valid |-> rel_tag.resv ==
      (work_front.tag.resv || work_released < int'(work_front.resv_cells)));
  a_release_after_read :
  assert property (rel_valid && work_released + 1 < int'(work_front.cells) |-> work_link_read);
  a_walker_read :
  assert property (rd_valid && !port_read |->
      rd_cell == work_cell && !work_link_read && work_released + 1 < int'(work_front.cells));

  // Flush status
  a_flush_done :
  assert property (flush_done == (~flush_model & own_queues()));

  // Handshakes
  ltm_handshake_check #(
      .WIDTH(CELL_W + TAG_W + 1)
  ) u_release_check (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rel_valid),
      .ready(rel_ready),
      .data ({rel_ptr, rel_tag, rel_charged})
  );

  ltm_handshake_check #(
      .WIDTH(CELL_W + PKT_CELLS_W + TAG_W)
  ) u_chain_check (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(chain_valid),
      .ready(chain_ready),
      .data ({chain_head, chain_cells, chain_tag})
  );

endmodule
