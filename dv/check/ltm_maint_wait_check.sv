// Wait of each walker's held release in the cell pool, against the multicast hold
module ltm_maint_wait_check
  import ltm_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            init_done,
    input logic [NUM_PORTS-1:0]            egr_valid,
    input logic [    LANES-1:0]            rel_valid,
    input logic [   HALVES-1:0][TAG_W-1:0] egr_tag,
    input logic [    LANES-1:0][TAG_W-1:0] rel_tag,
    input logic [   HALVES-1:0]            maint_held,
    input logic [   HALVES-1:0]            grant_maint,
    input logic [   HALVES-1:0]            maint_blocked,
    input logic [    LANES-1:0]            egress_counted,
    input logic                            mcast_hold
);
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int HOLD_AFTER = 16;
  localparam int SHARE_TURNS = 7;

  int                sent_mcast;
  int                returned_mcast;
  int                counted_now;
  int                sent;
  int                outstanding;
  int                budget;
  int                budget_now;
  int                waited         [HALVES];
  int                blocked        [HALVES];
  logic [HALVES-1:0] due;
  logic [HALVES-1:0] rising;
  logic [HALVES-1:0] due_next;
  logic              hold_before;

  // Multicast cells sent by each half and returned on each lane in this cycle
  always_comb begin
    sent_mcast = 0;
    for (int unsigned half = 0; half < HALVES; half++) begin
      logic sending;
      // Only the multicast bit of the tags is used
      /* verilator lint_off UNUSEDSIGNAL */
      tag_t tag;
      /* verilator lint_on UNUSEDSIGNAL */
      sending = 1'b0;
      tag = tag_t'(egr_tag[half]);
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (half_of_port(port_t'(port)) == half_t'(half) && egr_valid[port]) begin
          sending = 1'b1;
        end
      end
      sent_mcast += int'(sending && tag.mcast);
    end
    returned_mcast = 0;
    counted_now = 0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      tag_t tag;
      /* verilator lint_on UNUSEDSIGNAL */
      tag = tag_t'(rel_tag[lane]);
      returned_mcast += int'(rel_valid[lane] && init_done && tag.mcast);
      counted_now += int'(egress_counted[lane]);
    end
    for (int unsigned half = 0; half < HALVES; half++) begin
      due[half]      = maint_held[half] && blocked[half] >= HOLD_AFTER;
      rising[half]   = maint_held[half] && !grant_maint[half] && maint_blocked[half]
                       && blocked[half] == HOLD_AFTER - 1;
      // Another walker can reach its last loss in the cycle one is granted, and then
      // keeps the hold up, so the end of the hold looks at the walkers due next cycle
      due_next[half] = (due[half] && !grant_maint[half]) || rising[half];
    end
  end

  // Multicast cells sent and not yet counted, the releases in the port registers included
  assign outstanding = sent + counted_now;
  assign budget_now  = (mcast_hold && !hold_before) ? outstanding : budget;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent        <= 0;
      budget      <= 0;
      hold_before <= 1'b0;
      for (int unsigned half = 0; half < HALVES; half++) begin
        waited[half]  <= 0;
        blocked[half] <= 0;
      end
    end else begin
      sent        <= sent + sent_mcast - returned_mcast;
      budget      <= budget_now;
      hold_before <= mcast_hold;
      for (int unsigned half = 0; half < HALVES; half++) begin
        if (!maint_held[half] || grant_maint[half]) begin
          waited[half]  <= 0;
          blocked[half] <= 0;
        end else begin
          waited[half]  <= waited[half] + 1;
          blocked[half] <= blocked[half] + int'(maint_blocked[half]);
        end
      end
    end
  end

  // No multicast cell leaves while the hold is up
  a_no_mcast_in_hold :
  assert property (sent_mcast != 0 |-> !mcast_hold);

  // The hold is up while some walker's release has lost the count update
  // HOLD_AFTER times and is not yet taken
  a_hold_early :
  assert property (mcast_hold |-> due != '0);
  a_hold_kept :
  assert property (mcast_hold && (grant_maint & due) == '0 |=> mcast_hold);

  for (genvar half = 0; half < HALVES; half++) begin : g_walker
    localparam logic [HALVES-1:0] OTHERS = ~(HALVES'(1) << half);

    a_hold_rise :
    assert property (rising[half] |=> mcast_hold);
    a_hold_ends :
    assert property (grant_maint[half] && (due_next & OTHERS) == '0 |=> !mcast_hold);

    // Taken within HOLD_AFTER + SHARE_TURNS + 1 + M cycles, M counted when the hold rose
    a_wait_free :
    assert property (maint_held[half] && !mcast_hold |-> waited[half] <= HOLD_AFTER + SHARE_TURNS);
    a_wait_hold :
    assert property (mcast_hold |-> waited[half] <= HOLD_AFTER + SHARE_TURNS + budget_now);
  end

  // A walker granted in the cycle another loses the count lane for the last time
  if (HALVES > 1) begin : g_halves
    c_grant_meets_rise :
    cover property (grant_maint != '0 && rising != '0);
  end

  // Returns of multicast cells never outnumber the sends
  a_sent_count :
  assert property (sent >= 0);

endmodule
