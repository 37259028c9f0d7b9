// Cell pointer manager. Free cells come out of a packed free list through a
// prefetch FIFO, one per allocation stream and cycle. Each lane has an egress
// release port and an internal port, which that lane's admission drops and
// maintenance walker share, and all of them run side by side through the
// release-count pipeline, so a multicast cell is freed only by its last replica
// and each port frees at most one cell per cycle. A counted walker release that
// keeps losing its count lane to egress holds back multicast emission until
// it is taken.
module ltm_cell_pool
  import ltm_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    output logic                 [LANES-1:0] alloc_valid,
    input  logic                 [LANES-1:0] alloc_ready,
    output cell_t                [LANES-1:0] alloc_cell,
    input  logic                 [LANES-1:0] rel_valid,
    input  cell_t                [LANES-1:0] rel_cell,
    input  tag_t                 [LANES-1:0] rel_tag,
           ltm_release_if.sink               drop_rel   [ LANES],
           ltm_release_if.sink               maint_rel  [HALVES],
           ltm_discharge_if.pool             discharge,
           ltm_cfg_if.pool                   cfg
);

  localparam int unsigned INTERNAL = LANES;
  localparam int unsigned SHARE_W = 3;

  // The maintenance walker's turn comes after seven drops while it waits
  localparam logic [SHARE_W-1:0] SHARE_TURN = '1;

  // Cycles a counted walker release loses to counted egress releases before
  // multicast emission is held
  localparam int unsigned HOLD_AFTER = 16;
  localparam int unsigned HOLD_W = $clog2(HOLD_AFTER + 1);

  logic                  init_done;
  logic [LANE_COUNT_W-1:0] rel_early;

  // Egress releases, registered at the port
  logic  [    LANES-1:0] egress_valid;
  cell_t                 egress_cell       [    LANES];
  tag_t                  egress_tag        [    LANES];
  logic  [    LANES-1:0] egress_counted;

  // Internal release channels and their holding registers, one set per lane
  cell_t [    LANES-1:0] drop_rel_ptr;
  tag_t  [    LANES-1:0] drop_rel_tag;
  logic  [    LANES-1:0] drop_rel_charged;
  cell_t [    LANES-1:0] maint_rel_ptr;
  tag_t  [    LANES-1:0] maint_rel_tag;
  logic  [    LANES-1:0] maint_rel_charged;
  logic  [    LANES-1:0] drop_valid;
  logic  [    LANES-1:0] drop_ready;
  logic  [    LANES-1:0] drop_held;
  cell_t                 drop_cell         [    LANES];
  tag_t                  drop_tag          [    LANES];
  logic  [    LANES-1:0] drop_charged;
  logic  [    LANES-1:0] drop_counted;
  logic  [    LANES-1:0] drop_eligible;
  logic  [    LANES-1:0] maint_valid;
  logic  [    LANES-1:0] maint_ready;
  logic  [    LANES-1:0] maint_held;
  cell_t                 maint_cell        [    LANES];
  tag_t                  maint_tag         [    LANES];
  logic  [    LANES-1:0] maint_charged;
  logic  [    LANES-1:0] maint_counted;
  logic  [    LANES-1:0] maint_eligible;
  logic  [    LANES-1:0] grant_drop;
  logic  [    LANES-1:0] grant_maint;
  logic  [  SHARE_W-1:0] share_count       [    LANES];

  // Multicast hold
  logic  [    LANES-1:0] maint_blocked;
  logic  [   HOLD_W-1:0] hold_count        [    LANES];
  logic  [    LANES-1:0] maint_waiting;
  logic                  mcast_hold;

  // Release ports and freed cells: egress lanes first, then internal ports
  logic  [REL_PORTS-1:0] lane_valid;
  logic  [REL_PORTS-1:0] lane_counted;
  cell_t                 lane_cell         [REL_PORTS];
  tag_t                  lane_tag          [REL_PORTS];
  logic  [REL_PORTS-1:0] lane_charged;
  logic  [REL_PORTS-1:0] free_valid;
  cell_t                 free_cell         [REL_PORTS];
  tag_t                  free_tag          [REL_PORTS];
  logic  [REL_PORTS-1:0] free_charged;

  // Free list offers
  logic  [    LANES-1:0] offer_valid;
  logic  [    LANES-1:0] offer_ready;
  cell_t [    LANES-1:0] offer_cell;
  occ_t                  list_count;

  // Egress release ports
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      egress_valid <= '0;
      rel_early    <= '0;
    end else begin
      egress_valid <= rel_valid & {LANES{init_done}};
      rel_early    <= init_done ? '0 : LANE_COUNT_W'(unsigned'($countones(rel_valid)));
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_egress
    always_ff @(posedge clk) begin
      if (rel_valid[lane]) begin
        egress_cell[lane] <= rel_cell[lane];
        egress_tag[lane]  <= rel_tag[lane];
      end
    end

    assign egress_counted[lane] = egress_valid[lane] && egress_tag[lane].mcast;
  end

  // Internal ports: drops first, the maintenance walker in free cycles and on
  // its turn. An uncharged release is never counted, because drops and partial
  // chains free each cell once whatever their tag says. Internal port i counts
  // on count lane i, so it waits for a counted release of egress lane i.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_internal
    assign drop_valid[lane] = drop_rel[lane].valid;
    assign drop_rel_ptr[lane] = drop_rel[lane].ptr;
    assign drop_rel_tag[lane] = drop_rel[lane].tag;
    assign drop_rel_charged[lane] = drop_rel[lane].charged;
    assign maint_valid[lane] = maint_rel[lane].valid;
    assign maint_rel_ptr[lane] = maint_rel[lane].ptr;
    assign maint_rel_tag[lane] = maint_rel[lane].tag;
    assign maint_rel_charged[lane] = maint_rel[lane].charged;
    assign drop_counted[lane] = drop_tag[lane].mcast && drop_charged[lane];
    assign maint_counted[lane] = maint_tag[lane].mcast && maint_charged[lane];

    assign drop_eligible[lane] = drop_held[lane] && !(drop_counted[lane] && egress_counted[lane]);
    assign maint_eligible[lane] = maint_held[lane]
        && !(maint_counted[lane] && egress_counted[lane]);
    assign grant_maint[lane] = maint_eligible[lane]
        && (share_count[lane] == SHARE_TURN || !drop_eligible[lane]);
    assign grant_drop[lane] = drop_eligible[lane] && !grant_maint[lane];

    assign drop_ready[lane] = rst_n && init_done && (!drop_held[lane] || grant_drop[lane]);
    assign maint_ready[lane] = rst_n && init_done && (!maint_held[lane] || grant_maint[lane]);
    assign drop_rel[lane].ready = drop_ready[lane];
    assign maint_rel[lane].ready = maint_ready[lane];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        drop_held[lane]   <= 1'b0;
        maint_held[lane]  <= 1'b0;
        share_count[lane] <= '0;
      end else begin
        if (drop_valid[lane] && drop_ready[lane]) begin
          drop_held[lane] <= 1'b1;
        end else if (grant_drop[lane]) begin
          drop_held[lane] <= 1'b0;
        end

        if (maint_valid[lane] && maint_ready[lane]) begin
          maint_held[lane] <= 1'b1;
        end else if (grant_maint[lane]) begin
          maint_held[lane] <= 1'b0;
        end

        if (!maint_held[lane] || grant_maint[lane]) begin
          share_count[lane] <= '0;
        end else if (grant_drop[lane] && share_count[lane] != SHARE_TURN) begin
          share_count[lane] <= share_count[lane] + 1'b1;
        end
      end
    end

    // Multicast hold. Once the egress side has no multicast cells left to
    // return, the count lane is free for the walker, and the hold ends with its
    // grant.
    assign maint_blocked[lane] = maint_held[lane] && maint_counted[lane] && egress_counted[lane];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        hold_count[lane]    <= '0;
        maint_waiting[lane] <= 1'b0;
      end else if (!maint_held[lane] || grant_maint[lane]) begin
        hold_count[lane]    <= '0;
        maint_waiting[lane] <= 1'b0;
      end else if (maint_blocked[lane] && hold_count[lane] != HOLD_W'(HOLD_AFTER)) begin
        hold_count[lane]    <= hold_count[lane] + 1'b1;
        maint_waiting[lane] <= (hold_count[lane] == HOLD_W'(HOLD_AFTER - 1));
      end
    end

    // Either egress lane can carry any half's multicast cells, so a waiting
    // walker holds multicast emission in every half.
    assign maint_rel[lane].mcast_hold = mcast_hold;
    assign drop_rel[lane].mcast_hold  = 1'b0;

    always_ff @(posedge clk) begin
      if (drop_valid[lane] && drop_ready[lane]) begin
        drop_cell[lane]    <= drop_rel_ptr[lane];
        drop_tag[lane]     <= drop_rel_tag[lane];
        drop_charged[lane] <= drop_rel_charged[lane];
      end
      if (maint_valid[lane] && maint_ready[lane]) begin
        maint_cell[lane]    <= maint_rel_ptr[lane];
        maint_tag[lane]     <= maint_rel_tag[lane];
        maint_charged[lane] <= maint_rel_charged[lane];
      end
    end
  end

  assign mcast_hold = |maint_waiting;

  // Release counts
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_valid[lane]            = egress_valid[lane];
      lane_counted[lane]          = egress_tag[lane].mcast;
      lane_cell[lane]             = egress_cell[lane];
      lane_tag[lane]              = egress_tag[lane];
      lane_charged[lane]          = 1'b1;

      lane_valid[INTERNAL+lane]   = grant_drop[lane] || grant_maint[lane];
      lane_counted[INTERNAL+lane] = grant_maint[lane] ? maint_counted[lane] : drop_counted[lane];
      lane_cell[INTERNAL+lane]    = grant_maint[lane] ? maint_cell[lane] : drop_cell[lane];
      lane_tag[INTERNAL+lane]     = grant_maint[lane] ? maint_tag[lane] : drop_tag[lane];
      lane_charged[INTERNAL+lane] = grant_maint[lane] ? maint_charged[lane] : drop_charged[lane];
    end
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

  // Free list
  ltm_free_list #(
      .WIDTH (CELL_W),
      .COUNT (NUM_CELLS),
      .PUSHES(REL_PORTS),
      .POPS  (LANES)
  ) u_free_list (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(free_valid),
      .push_entry(free_cell),
      .pop_valid (offer_valid),
      .pop_ready (offer_ready),
      .pop_entry (offer_cell),
      .free_count(list_count)
  );

  // Allocation. One stream takes the prefetch head directly. Two streams each
  // get an offer register, filled from the head with lane 0 first, because a
  // cell offered on one stream must stay there until it is taken.
  if (LANES == 1) begin : g_alloc_single
    assign alloc_valid = rst_n && init_done && offer_valid;
    assign alloc_cell = offer_cell;
    assign offer_ready = alloc_ready && rst_n && init_done;
    assign cfg.free_count = list_count;
    assign cfg.pool_empty = init_done && !offer_valid;
  end else begin : g_alloc_lanes
    logic  [LANES-1:0] held;
    cell_t [LANES-1:0] held_cell;
    logic  [LANES-1:0] need;
    logic  [LANES-1:0] fill;
    lane_t             source     [LANES];
    occ_t              held_count;

    // Lane l fills from the offer after those taken by the lanes before it. The offer
    // registers fill during the sweep already, so that both streams offer a cell from the
    // first cycle of init_done and the pool never reads as exhausted there.
    always_comb begin
      lane_t taken;
      taken = '0;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        source[lane] = taken;
        need[lane]   = rst_n && (!held[lane] || (init_done && alloc_ready[lane]));
        fill[lane]   = need[lane] && offer_valid[taken];
        taken        = taken + lane_t'(fill[lane]);
      end
    end

    // Takes from the free list are a prefix of its offers
    always_comb begin
      logic [LANE_W:0] fills;
      fills = '0;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        fills = fills + (LANE_W + 1)'(fill[lane]);
      end
      for (int unsigned index = 0; index < LANES; index++) begin
        offer_ready[index] = ((LANE_W + 1)'(index) < fills);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held <= '0;
      end else begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          if (need[lane]) begin
            held[lane] <= fill[lane];
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (fill[lane]) begin
          held_cell[lane] <= offer_cell[source[lane]];
        end
      end
    end

    always_comb begin
      held_count = '0;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        held_count = held_count + occ_t'(held[lane]);
      end
    end

    assign alloc_valid = held & {LANES{rst_n && init_done}};
    assign alloc_cell = held_cell;
    assign cfg.free_count = list_count + held_count;
    assign cfg.pool_empty = init_done && !(|held);
  end

  // Status and ingress discharge
  assign cfg.init_done = init_done;
  assign cfg.rel_early = rel_early;

  for (genvar port = 0; port < REL_PORTS; port++) begin : g_discharge
    assign discharge.valid[port] = free_valid[port] && free_charged[port];
    assign discharge.tag[port]   = free_tag[port];
  end

endmodule
