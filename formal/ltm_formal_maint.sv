// Proof harness of the walker's counted release: the cell pool beside an egress side
// that sends multicast cells only while the pool does not hold them
module ltm_formal_maint
  import ltm_pkg::*;
(
    input logic clk,

    // Allocation and egress side
    input logic  alloc_take,
    input logic  send_mcast,
    input logic  return_valid,
    input cell_t return_cell,
    input tag_t  return_tag,

    // Offers of the two internal sources
    input logic  drop_offer,
    input cell_t drop_offer_cell,
    input tag_t  drop_offer_tag,
    input logic  maint_offer,
    input cell_t maint_offer_cell,
    input tag_t  maint_offer_tag,
    input logic  maint_offer_charged
);

  localparam int unsigned HOLD_AFTER = 16;
  localparam int unsigned SHARE_TURNS = 7;
  localparam int unsigned SENT_W = 10;

  typedef logic [SENT_W-1:0] sent_t;
  typedef logic [SENT_W+1:0] wait_t;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  ltm_release_if drop_rel[LANES] ();
  ltm_release_if maint_rel[HALVES] ();
  ltm_discharge_if discharge ();
  ltm_cfg_if cfg ();

  logic  alloc_valid;
  cell_t alloc_cell;

  ltm_cell_pool u_cell_pool (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_valid(alloc_valid),
      .alloc_ready(alloc_take),
      .alloc_cell (alloc_cell),
      .rel_valid  (return_valid),
      .rel_cell   (return_cell),
      .rel_tag    (return_tag),
      .drop_rel   (drop_rel),
      .maint_rel  (maint_rel),
      .discharge  (discharge.pool),
      .cfg        (cfg.pool)
  );

  // Internal sources, each holding its offer until it is taken
  logic  drop_valid;
  cell_t drop_cell;
  tag_t  drop_tag;
  logic  maint_valid;
  cell_t maint_cell;
  tag_t  maint_tag;
  logic  maint_charged;

  assign drop_rel[0].valid = drop_valid;
  assign drop_rel[0].ptr = drop_cell;
  assign drop_rel[0].tag = drop_tag;
  assign drop_rel[0].charged = 1'b0;
  assign maint_rel[0].valid = maint_valid;
  assign maint_rel[0].ptr = maint_cell;
  assign maint_rel[0].tag = maint_tag;
  assign maint_rel[0].charged = maint_charged;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_valid  <= 1'b0;
      maint_valid <= 1'b0;
    end else begin
      if (drop_offer) begin
        drop_valid <= 1'b1;
      end else if (drop_rel[0].ready) begin
        drop_valid <= 1'b0;
      end
      if (maint_offer) begin
        maint_valid <= 1'b1;
      end else if (maint_rel[0].ready) begin
        maint_valid <= 1'b0;
      end
    end

    if (drop_offer) begin
      drop_cell <= drop_offer_cell;
      drop_tag  <= drop_offer_tag;
    end
    if (maint_offer) begin
      maint_cell    <= maint_offer_cell;
      maint_tag     <= maint_offer_tag;
      maint_charged <= maint_offer_charged;
    end
  end

  // Multicast cells sent and not yet returned
  sent_t sent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent <= '0;
    end else begin
      sent <= sent + sent_t'(send_mcast) - sent_t'(return_valid && return_tag.mcast);
    end
  end

  // Environment: a multicast address comes back only after it was sent, the dequeue
  // engine sends none while the hold is up, and an offer waits for its ready
  always_comb begin
    if (rst_n) begin
      if (return_valid && return_tag.mcast) begin
        assume (sent != '0);
      end
      if (send_mcast) begin
        assume (!maint_rel[0].mcast_hold);
        assume (sent != '1);
      end
      if (drop_offer) begin
        assume (!drop_valid || drop_rel[0].ready);
      end
      if (maint_offer) begin
        assume (!maint_valid || maint_rel[0].ready);
      end
    end
  end

  // The walker release the pool holds, and the counted egress release in its port
  // register
  logic held;
  logic held_counted;
  logic egress_counted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held           <= 1'b0;
      egress_counted <= 1'b0;
    end else begin
      if (maint_valid && maint_rel[0].ready) begin
        held <= 1'b1;
      end else if (u_cell_pool.grant_maint) begin
        held <= 1'b0;
      end
      egress_counted <= return_valid && cfg.init_done && return_tag.mcast;
    end

    if (maint_valid && maint_rel[0].ready) begin
      held_counted <= maint_tag.mcast && maint_charged;
    end
  end

  // Counted egress releases still to reach the counts
  sent_t outstanding;

  assign outstanding = sent + sent_t'(egress_counted);

  // Cycles the held walker release has waited, by cause
  logic  waiting;
  logic  blocked;
  logic  restart;
  wait_t waited;
  wait_t free_blocked;
  wait_t hold_blocked;
  wait_t drop_turns;
  logic  hold_before;
  sent_t budget;
  sent_t budget_now;

  assign waiting = held && !u_cell_pool.grant_maint;
  assign blocked = held && held_counted && egress_counted;
  assign restart = !held || u_cell_pool.grant_maint;
  assign budget_now = (maint_rel[0].mcast_hold && !hold_before) ? outstanding : budget;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      waited       <= '0;
      free_blocked <= '0;
      hold_blocked <= '0;
      drop_turns   <= '0;
    end else begin
      waited       <= waited + wait_t'(waiting);
      free_blocked <= free_blocked + wait_t'(blocked && !maint_rel[0].mcast_hold);
      hold_blocked <= hold_blocked + wait_t'(blocked && maint_rel[0].mcast_hold);
      drop_turns   <= drop_turns + wait_t'(waiting && !blocked);
    end

    if (!rst_n) begin
      hold_before <= 1'b0;
    end else begin
      hold_before <= maint_rel[0].mcast_hold;
    end
    budget <= budget_now;
  end

`ifdef PROVE_WAIT
  // The held walker release is taken by its cycle HOLD_AFTER + SHARE_TURNS + 1 + M, M the
  // counted egress releases outstanding when the hold rose
  always_comb begin
    if (rst_n) begin
      a_held : assert (held == u_cell_pool.maint_held);
      a_grant_held : assert (!u_cell_pool.grant_maint || held);
      a_hold_flag : assert (maint_rel[0].mcast_hold == (u_cell_pool.hold_count[0] == 5'(HOLD_AFTER)));
      a_hold_held : assert (!maint_rel[0].mcast_hold || held);
      a_drop_hold : assert (!drop_rel[0].mcast_hold);
      a_causes : assert (waited == free_blocked + hold_blocked + drop_turns);
      a_free_blocked : assert (free_blocked == wait_t'(u_cell_pool.hold_count[0]));
      a_drop_turns : assert (drop_turns <= wait_t'(u_cell_pool.share_count[0]));
      if (maint_rel[0].mcast_hold) begin
        a_hold_budget : assert (hold_blocked + wait_t'(outstanding) <= wait_t'(budget_now));
        a_wait_hold : assert (waited <= wait_t'(HOLD_AFTER + SHARE_TURNS) + wait_t'(budget_now));
      end else begin
        a_hold_none : assert (hold_blocked == '0);
        a_wait_free : assert (waited <= wait_t'(HOLD_AFTER + SHARE_TURNS));
      end
    end
  end
`endif

`ifdef COVER
  always_comb begin
    if (rst_n) begin
      c_hold : cover (maint_rel[0].mcast_hold && egress_counted);
      c_taken_in_hold : cover (maint_rel[0].mcast_hold && u_cell_pool.grant_maint);
    end
  end
`endif

endmodule
