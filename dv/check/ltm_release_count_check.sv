// Checker bound into ltm_release_count
module ltm_release_count_check
  import ltm_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  swept,
    input logic  [REL_PORTS-1:0] in_valid,
    input logic  [REL_PORTS-1:0] in_counted,
    input logic  [    LANES-1:0] update_read,
    input cell_t                 update_addr [LANES],
    input logic  [ RCOUNT_W-1:0] count_sum   [LANES],
    input logic  [ RCOUNT_W-1:0] update_limit[LANES],
    input logic  [    LANES-1:0] complete
);

  typedef logic [RCOUNT_W-1:0] count_t;

  // Counted releases of each cell since it was last freed, kept apart from the
  // partial counts and advanced in lane order
  count_t taken[NUM_CELLS];
  count_t expect_sum[LANES];

  always_comb begin
    for (int unsigned r = 0; r < LANES; r++) begin
      expect_sum[r] = taken[update_addr[r]];
      for (int unsigned w = 0; w < r; w++) begin
        if (update_read[w] && update_addr[w] == update_addr[r]) begin
          expect_sum[r] = complete[w] ? '0 : expect_sum[w] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned index = 0; index < NUM_CELLS; index++) begin
        taken[index] <= '0;
      end
    end else begin
      for (int unsigned r = 0; r < LANES; r++) begin
        if (update_read[r]) begin
          taken[update_addr[r]] <= complete[r] ? '0 : expect_sum[r] + 1'b1;
        end
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_quiet_until_swept :
  assert property (!swept |-> in_valid == '0);
  a_swept_held :
  assert property (swept |=> swept);

  for (genvar r = 0; r < LANES; r++) begin : g_lane
    // One counted release per count lane: egress lane r or internal port r
    a_one_counted :
    assert property (!(in_valid[r] && in_counted[r] && in_valid[LANES+r] && in_counted[LANES+r]));

    // A count read while its entry is being written comes back undefined,
    // so an unknown sum here means a missed forward
    a_count_known :
    assert property (update_read[r] |-> !$isunknown(count_sum[r]));

    // A count never passes R-1 while every replica carries the same R
    a_count_below_limit :
    assert property (update_read[r] |-> count_sum[r] <= update_limit[r]);

    // The partial counts add up to the releases taken since the cell was freed
    a_sum_matches :
    assert property (update_read[r] |-> count_sum[r] == expect_sum[r]);
  end

  // Two releases of one cell in a cycle: at most one frees it
  if (LANES > 1) begin : g_same_cell
    a_same_cell_once :
    assert property (&update_read && update_addr[0] == update_addr[1] |-> !(&complete));
  end

endmodule
