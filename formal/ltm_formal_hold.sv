// Proof harness of the dequeue engine's side of the multicast hold
module ltm_formal_hold
  import ltm_pkg::*;
(
    input logic clk,
    input logic reset_in,

    // Calendar and port state
    input logic                  slot_valid_in,
    input port_t                 slot_port_in,
    input logic  [NUM_PORTS-1:0] credit_in,
    input logic  [NUM_PORTS-1:0] up_in,

    // Queue link manager
    input logic                   done_valid_in,
    input queue_t                 done_queue_in,
    input node_t                  done_node_in,
    input desc_t                  done_desc_in,
    input tier_e                  done_tier_in,
    input logic  [NUM_QUEUES-1:0] empty_in,
    input cell_t                  rd_next_in,

    // Cell pool
    input logic maint_ready_in,
    input logic mcast_hold_in,

    // Admission's partial chains
    input logic                   chain_valid_in,
    input cell_t                  chain_head_in,
    input logic [PKT_CELLS_W-1:0] chain_cells_in,
    input tag_t                   chain_tag_in,

    // Scheduler, watchdog and settings
    input logic      [NUM_QUEUES-1:0] inflight_in,
    input logic      [NUM_QUEUES-1:0] storm_in,
    input breakout_e                  mode_in,
    input logic                       flush_in,
    input queue_t                     flush_queue_in
);

  // Reset in the first cycle, and free from then on, so a reset can land in mid-hold
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started && reset_in;

  ltm_slot_if slot ();
  ltm_queue_if queue ();
  ltm_cell_link_if cell_link ();
  ltm_release_if maint_rel ();
  ltm_chain_if chain ();
  ltm_egress_if egress ();
  ltm_port_if port ();
  ltm_id_return_if id_return ();
  ltm_wd_if wd ();
  ltm_cfg_if cfg ();

  logic [NUM_PORTS-1:0] egr_valid;
  cell_t                egr_cell;
  logic                 egr_sop;
  logic                 egr_eop;
  logic [    LEN_W-1:0] egr_len;
  logic [  CLASS_W-1:0] egr_tc;
  logic                 egr_ce;
  tag_t                 egr_tag;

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

  // Every input is free. The hold is a flop in the cell pool, but a free hold
  // takes in every sequence the pool can make.
  assign slot.slot_valid = slot_valid_in;
  assign slot.slot_port = slot_port_in;
  assign slot.credit_ok = credit_in;
  assign port.up = up_in;

  assign queue.done_valid = done_valid_in;
  assign queue.done_queue = done_queue_in;
  assign queue.done_node = done_node_in;
  assign queue.done_desc = done_desc_in;
  assign queue.done_tier = done_tier_in;
  assign queue.empty = empty_in;
  assign cell_link.rd_next = rd_next_in;

  assign maint_rel.ready = maint_ready_in;
  assign maint_rel.mcast_hold = mcast_hold_in;

  assign chain.valid = chain_valid_in;
  assign chain.head = chain_head_in;
  assign chain.cells = chain_cells_in;
  assign chain.tag = chain_tag_in;

  assign egress.inflight = inflight_in;
  assign wd.storm = storm_in;
  assign cfg.mode = mode_in;
  assign cfg.flush_valid = flush_in;
  assign cfg.flush_queue = flush_queue_in;

  // The walker's offer of the cycle before
  logic  offer_waiting;
  cell_t offer_ptr;
  tag_t  offer_tag;
  logic  offer_charged;

  always_ff @(posedge clk) begin
    offer_waiting <= rst_n && maint_rel.valid && !maint_rel.ready;
    offer_ptr     <= maint_rel.ptr;
    offer_tag     <= maint_rel.tag;
    offer_charged <= maint_rel.charged;
  end

  logic mcast_sent;
  logic mcast_ready;

  assign mcast_sent = egr_valid != '0 && egr_tag.mcast;

  // The slot's port has a multicast cell, credit and its link up
  assign mcast_ready = slot.slot_valid && slot.credit_ok[slot.slot_port] && port.up[slot.slot_port]
      && u_dequeue.walker_ready[slot.slot_port] && egr_tag.mcast;

`ifdef PROVE_EMISSION
  // These are the dequeue engine's side of formal.maint.wait, where the harness
  // assumes them
  always_comb begin
    a_no_mcast_in_hold : assert (!(mcast_sent && maint_rel.mcast_hold));
    a_one_port : assert ((egr_valid & (egr_valid - 1'b1)) == '0);
    if (rst_n && offer_waiting) begin
      a_offer_kept : assert (maint_rel.valid && maint_rel.ptr == offer_ptr
          && maint_rel.tag == offer_tag && maint_rel.charged == offer_charged);
    end
  end
`endif

`ifdef COVER
  always_comb begin
    if (rst_n) begin
      c_mcast_sent : cover (mcast_sent);
      c_mcast_held : cover (mcast_ready && maint_rel.mcast_hold && egr_valid == '0);
      c_mcast_held_mid_packet : cover (mcast_ready && maint_rel.mcast_hold && !egr_sop
          && egr_valid == '0);
      c_unicast_in_hold : cover (egr_valid != '0 && !egr_tag.mcast && maint_rel.mcast_hold);
      c_offer_waits : cover (offer_waiting && maint_rel.tag.mcast);
    end
  end
`endif

endmodule
