// Wait of the walker's held release in the cell pool, against the multicast hold
module ltm_maint_wait_check
  import ltm_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 init_done,
    input logic [NUM_PORTS-1:0] egr_valid,
    input logic                 rel_valid,
    // Only the multicast bit of the tags is used
    /* verilator lint_off UNUSEDSIGNAL */
    input tag_t                 egr_tag,
    input tag_t                 rel_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                 maint_held,
    input logic                 grant_maint,
    input logic                 maint_blocked,
    input logic                 egress_counted,
    input logic                 mcast_hold
);
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int HOLD_AFTER = 16;
  localparam int SHARE_TURNS = 7;

  logic sent_mcast;
  logic returned_mcast;
  int   sent;
  int   outstanding;
  int   budget;
  int   budget_now;
  int   waited;
  int   blocked;
  logic hold_before;

  assign sent_mcast = (egr_valid != '0) && egr_tag.mcast;
  assign returned_mcast = rel_valid && init_done && rel_tag.mcast;

  // Multicast cells sent and not yet counted, the release in the port register included
  assign outstanding = sent + int'(egress_counted);
  assign budget_now = (mcast_hold && !hold_before) ? outstanding : budget;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent        <= 0;
      budget      <= 0;
      waited      <= 0;
      blocked     <= 0;
      hold_before <= 1'b0;
    end else begin
      sent        <= sent + int'(sent_mcast) - int'(returned_mcast);
      budget      <= budget_now;
      hold_before <= mcast_hold;
      if (!maint_held || grant_maint) begin
        waited  <= 0;
        blocked <= 0;
      end else begin
        waited  <= waited + 1;
        blocked <= blocked + int'(maint_blocked);
      end
    end
  end

  // No multicast cell leaves while the hold is up
  a_no_mcast_in_hold :
  assert property (sent_mcast |-> !mcast_hold);

  // The hold rises after the walker's release lost the count update HOLD_AFTER times,
  // and lasts until its grant
  a_hold_rise :
  assert property (maint_held && !grant_maint && maint_blocked && blocked == HOLD_AFTER - 1
                   |=> mcast_hold);
  a_hold_early :
  assert property (mcast_hold |-> maint_held && blocked >= HOLD_AFTER);
  a_hold_kept :
  assert property (mcast_hold && !grant_maint |=> mcast_hold);
  a_hold_ends :
  assert property (grant_maint |=> !mcast_hold);

  // Taken within HOLD_AFTER + SHARE_TURNS + 1 + M cycles, M counted when the hold rose
  a_wait_free :
  assert property (maint_held && !mcast_hold |-> waited <= HOLD_AFTER + SHARE_TURNS);
  a_wait_hold :
  assert property (mcast_hold |-> waited <= HOLD_AFTER + SHARE_TURNS + budget_now);

  // Returns of multicast cells never outnumber the sends
  a_sent_count :
  assert property (sent >= 0);

endmodule
