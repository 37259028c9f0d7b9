// Cell pointer manager. Free cells come out of a packed free list through a
// prefetch FIFO, one per cycle. The egress release port and an internal port,
// which admission drops and the maintenance walker share, run side by side
// through the release-count pipeline, so a multicast cell is freed only by its
// last replica and each port frees at most one cell per cycle. A counted walker
// release that keeps losing the count update to the egress port holds back
// multicast emission in the dequeue engine until it is taken.
module ltm_cell_pool
  import ltm_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    output logic                 alloc_valid,
    input  logic                 alloc_ready,
    output cell_t                alloc_cell,
    input  logic                 rel_valid,
    input  cell_t                rel_cell,
    input  tag_t                 rel_tag,
           ltm_release_if.sink   drop_rel,
           ltm_release_if.sink   maint_rel,
           ltm_discharge_if.pool discharge,
           ltm_cfg_if.pool       cfg
);

  localparam int unsigned REL_PORTS = 2;
  localparam int unsigned EGRESS = 0;
  localparam int unsigned INTERNAL = 1;
  localparam int unsigned SHARE_W = 3;

  // The maintenance walker's turn comes after seven drops while it waits
  localparam logic [SHARE_W-1:0] SHARE_TURN = '1;

  // Cycles a counted walker release loses to counted egress releases before
  // multicast emission is held
  localparam int unsigned HOLD_AFTER = 16;
  localparam int unsigned HOLD_W = $clog2(HOLD_AFTER + 1);

  logic                init_done;
  logic                offer_valid;
  logic                rel_early;

  // Egress release, registered at the port
  logic                egress_valid;
  cell_t               egress_cell;
  tag_t                egress_tag;
  logic                egress_counted;

  // Internal release holding registers
  logic                drop_valid;
  logic                drop_ready;
  logic                drop_held;
  cell_t               drop_cell;
  tag_t                drop_tag;
  logic                drop_charged;
  logic                drop_counted;
  logic                drop_eligible;
  logic                maint_valid;
  logic                maint_ready;
  logic                maint_held;
  cell_t               maint_cell;
  tag_t                maint_tag;
  logic                maint_charged;
  logic                maint_counted;
  logic                maint_eligible;
  logic                grant_drop;
  logic                grant_maint;
  logic  [SHARE_W-1:0] share_count;

  // Multicast hold
  logic                maint_blocked;
  logic  [ HOLD_W-1:0] hold_count;
  logic                mcast_hold;

  // Release-count lanes and freed cells
  logic  [  REL_PORTS-1:0] lane_valid;
  logic  [  REL_PORTS-1:0] lane_counted;
  cell_t               lane_cell      [REL_PORTS];
  tag_t                lane_tag       [REL_PORTS];
  logic  [  REL_PORTS-1:0] lane_charged;
  logic  [  REL_PORTS-1:0] free_valid;
  cell_t               free_cell      [REL_PORTS];
  tag_t                free_tag       [REL_PORTS];
  logic  [  REL_PORTS-1:0] free_charged;

  // Egress release port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      egress_valid <= 1'b0;
      rel_early    <= 1'b0;
    end else begin
      egress_valid <= rel_valid && init_done;
      rel_early    <= rel_valid && !init_done;
    end
  end

  always_ff @(posedge clk) begin
    if (rel_valid) begin
      egress_cell <= rel_cell;
      egress_tag  <= rel_tag;
    end
  end

  assign egress_counted = egress_valid && egress_tag.mcast;

  // Internal port: drops first, the maintenance walker in free cycles and on
  // its turn. An uncharged release is never counted, because drops and partial
  // chains free each cell once whatever their tag says.
  assign drop_valid = drop_rel.valid;
  assign maint_valid = maint_rel.valid;
  assign drop_counted = drop_tag.mcast && drop_charged;
  assign maint_counted = maint_tag.mcast && maint_charged;

  // One count update per cycle, so a counted internal release waits for a
  // counted egress release
  assign drop_eligible = drop_held && !(drop_counted && egress_counted);
  assign maint_eligible = maint_held && !(maint_counted && egress_counted);
  assign grant_maint = maint_eligible && (share_count == SHARE_TURN || !drop_eligible);
  assign grant_drop = drop_eligible && !grant_maint;

  assign drop_ready = rst_n && init_done && (!drop_held || grant_drop);
  assign maint_ready = rst_n && init_done && (!maint_held || grant_maint);
  assign drop_rel.ready = drop_ready;
  assign maint_rel.ready = maint_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_held   <= 1'b0;
      maint_held  <= 1'b0;
      share_count <= '0;
    end else begin
      if (drop_valid && drop_ready) begin
        drop_held <= 1'b1;
      end else if (grant_drop) begin
        drop_held <= 1'b0;
      end

      if (maint_valid && maint_ready) begin
        maint_held <= 1'b1;
      end else if (grant_maint) begin
        maint_held <= 1'b0;
      end

      if (!maint_held || grant_maint) begin
        share_count <= '0;
      end else if (grant_drop && share_count != SHARE_TURN) begin
        share_count <= share_count + 1'b1;
      end
    end
  end

  // Multicast hold. Once the egress side has no multicast cells left to return,
  // the count update is free for the walker, and the hold ends with its grant.
  assign maint_blocked = maint_held && maint_counted && egress_counted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_count <= '0;
      mcast_hold <= 1'b0;
    end else if (!maint_held || grant_maint) begin
      hold_count <= '0;
      mcast_hold <= 1'b0;
    end else if (maint_blocked && hold_count != HOLD_W'(HOLD_AFTER)) begin
      hold_count <= hold_count + 1'b1;
      mcast_hold <= (hold_count == HOLD_W'(HOLD_AFTER - 1));
    end
  end

  assign maint_rel.mcast_hold = mcast_hold;
  assign drop_rel.mcast_hold  = 1'b0;

  always_ff @(posedge clk) begin
    if (drop_valid && drop_ready) begin
      drop_cell    <= drop_rel.ptr;
      drop_tag     <= drop_rel.tag;
      drop_charged <= drop_rel.charged;
    end
    if (maint_valid && maint_ready) begin
      maint_cell    <= maint_rel.ptr;
      maint_tag     <= maint_rel.tag;
      maint_charged <= maint_rel.charged;
    end
  end

  // Release counts
  always_comb begin
    lane_valid[EGRESS]     = egress_valid;
    lane_counted[EGRESS]   = egress_tag.mcast;
    lane_cell[EGRESS]      = egress_cell;
    lane_tag[EGRESS]       = egress_tag;
    lane_charged[EGRESS]   = 1'b1;

    lane_valid[INTERNAL]   = grant_drop || grant_maint;
    lane_counted[INTERNAL] = grant_maint ? maint_counted : drop_counted;
    lane_cell[INTERNAL]    = grant_maint ? maint_cell : drop_cell;
    lane_tag[INTERNAL]     = grant_maint ? maint_tag : drop_tag;
    lane_charged[INTERNAL] = grant_maint ? maint_charged : drop_charged;
  end

  ltm_release_count u_release_count (
      .clk         (clk),
      .rst_n       (rst_n),
      .swept       (init_done),
      .in_valid    (lane_valid),
      .in_counted  (lane_counted),
      .in_cell     (lane_cell),
      .in_tag      (lane_tag),
      .in_charged  (lane_charged),
      .free_valid  (free_valid),
      .free_cell   (free_cell),
      .free_tag    (free_tag),
      .free_charged(free_charged)
  );

  // Free list and allocation
  ltm_free_list #(
      .WIDTH(CELL_W),
      .COUNT(NUM_CELLS)
  ) u_free_list (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(free_valid),
      .push_entry(free_cell),
      .pop_valid (offer_valid),
      .pop_ready (alloc_ready && rst_n && init_done),
      .pop_entry (alloc_cell),
      .free_count(cfg.free_count)
  );

  assign alloc_valid = rst_n && init_done && offer_valid;

  // Status and ingress discharge
  assign cfg.init_done = init_done;
  assign cfg.pool_empty = init_done && !offer_valid;
  assign cfg.rel_early = rel_early;

  for (genvar lane = 0; lane < REL_PORTS; lane++) begin : g_discharge
    assign discharge.valid[lane] = free_valid[lane] && free_charged[lane];
    assign discharge.tag[lane]   = free_tag[lane];
  end

endmodule
