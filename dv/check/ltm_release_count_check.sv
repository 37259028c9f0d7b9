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
    input logic  [    LANES-1:0] complete,
    input logic  [ RCOUNT_W-1:0] next_count  [LANES],
    input logic                  update_same,
    input logic  [    LANES-1:0] write_valid,
    input cell_t                 write_addr  [LANES],
    input logic  [ RCOUNT_W-1:0] write_count [LANES],
    input cell_t                 sweep_cell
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

  // Partial counts of the two-lane build, one per count lane, mirrored from the write
  // port of each lane's RAMs. An update adds one to its own lane's newest partial count,
  // or on completion cancels the other lane's, which is lane 0's new count when both
  // lanes update the cell in one cycle. A written count and the other lane's newest one
  // add up to the releases taken.
  if (LANES > 1) begin : g_partial
    count_t mirror[LANES][NUM_CELLS];
    count_t newest[LANES][LANES];
    count_t written_other[LANES];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int unsigned w = 0; w < LANES; w++) begin
          for (int unsigned index = 0; index < NUM_CELLS; index++) begin
            mirror[w][index] <= '0;
          end
        end
      end else begin
        for (int unsigned w = 0; w < LANES; w++) begin
          if (!swept) begin
            mirror[w][sweep_cell] <= '0;
          end else if (write_valid[w]) begin
            mirror[w][write_addr[w]] <= write_count[w];
          end
        end
      end
    end

    always_comb begin
      for (int unsigned r = 0; r < LANES; r++) begin
        for (int unsigned w = 0; w < LANES; w++) begin
          if (write_valid[w] && write_addr[w] == update_addr[r]) begin
            newest[r][w] = write_count[w];
          end else begin
            newest[r][w] = mirror[w][update_addr[r]];
          end
        end
        if (write_valid[1-r] && write_addr[1-r] == write_addr[r]) begin
          written_other[r] = write_count[1-r];
        end else begin
          written_other[r] = mirror[1-r][write_addr[r]];
        end
      end
    end

    for (genvar r = 0; r < LANES; r++) begin : g_partial_lane
      a_partial_own :
      assert property (update_read[r] && !complete[r] |-> next_count[r] == newest[r][r] + 1'b1);
      a_partial_written :
      assert property (write_valid[r] |-> write_count[r] + written_other[r] == taken[write_addr[r]]);
    end

    a_partial_cancel_0 :
    assert property (update_read[0] && complete[0] |-> next_count[0] + newest[0][1] == '0);
    a_partial_cancel_1 :
    assert property (update_read[1] && complete[1] |->
        next_count[1] + (update_same ? next_count[0] : newest[1][0]) == '0);
    a_partial_pair :
    assert property (&update_read && update_addr[0] == update_addr[1] |-> update_same);
  end else begin : g_one_count
    // The one-lane build has no partial counts, so these ports stay unread
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-but-set-variable"
    logic unused_partial;

    assign unused_partial = ^{next_count[0], update_same, write_valid, write_addr[0],
        write_count[0], sweep_cell};
`pragma diagnostic pop
  end

endmodule
