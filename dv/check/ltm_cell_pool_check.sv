// Checker bound into ltm_cell_pool
module ltm_cell_pool_check
  import ltm_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic  [    LANES-1:0] alloc_valid,
    input logic  [    LANES-1:0] alloc_ready,
    input cell_t [    LANES-1:0] alloc_cell,
    input logic  [    LANES-1:0] rel_valid,
    input logic                  init_done,
    input logic  [LANE_COUNT_W-1:0] rel_early,
    input logic                  pool_empty,
    input occ_t                  free_count,
    input logic  [    LANES-1:0] drop_valid,
    input logic  [    LANES-1:0] drop_ready,
    input cell_t [    LANES-1:0] drop_cell,
    input tag_t  [    LANES-1:0] drop_tag,
    input logic  [    LANES-1:0] drop_charged,
    input logic  [    LANES-1:0] maint_valid,
    input logic  [    LANES-1:0] maint_ready,
    input cell_t [    LANES-1:0] maint_cell,
    input tag_t  [    LANES-1:0] maint_tag,
    input logic  [    LANES-1:0] maint_charged,
    input logic  [REL_PORTS-1:0] lane_valid,
    input logic  [REL_PORTS-1:0] lane_counted,
    input logic  [REL_PORTS-1:0] free_valid,
    input cell_t                 free_cell    [REL_PORTS]
);

  // Cells handed out and not yet back in the free list
  logic owned[NUM_CELLS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned index = 0; index < NUM_CELLS; index++) begin
        owned[index] <= 1'b0;
      end
    end else begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (alloc_valid[lane] && alloc_ready[lane]) begin
          owned[alloc_cell[lane]] <= 1'b1;
        end
      end
      for (int unsigned port = 0; port < REL_PORTS; port++) begin
        if (free_valid[port]) begin
          owned[free_cell[port]] <= 1'b0;
        end
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // Allocation handshake
    a_alloc_known :
    assert property (disable iff (!rst_n) !$isunknown(alloc_valid[lane]));
    a_alloc_cell_known :
    assert property (disable iff (!rst_n) alloc_valid[lane] |-> !$isunknown(alloc_cell[lane]));
    a_alloc_held :
    assert property (disable iff (!rst_n) alloc_valid[lane] && !alloc_ready[lane] |=> alloc_valid[lane]);
    a_alloc_stable :
    assert property (disable iff (!rst_n) alloc_valid[lane] && !alloc_ready[lane] |=> $stable(
        alloc_cell[lane]
    ));
    a_alloc_not_owned :
    assert property (disable iff (!rst_n)
        alloc_valid[lane] && alloc_ready[lane] |-> !owned[alloc_cell[lane]]);

    // Internal sources hold a release until it is taken
    a_drop_known :
    assert property (disable iff (!rst_n) init_done |-> !$isunknown(drop_valid[lane]));
    a_drop_held :
    assert property (disable iff (!rst_n)
        init_done && drop_valid[lane] && !drop_ready[lane] |=> drop_valid[lane]);
    a_drop_stable :
    assert property (disable iff (!rst_n)
        init_done && drop_valid[lane] && !drop_ready[lane] |=> $stable(
        {drop_cell[lane], drop_tag[lane], drop_charged[lane]}
    ));
    a_maint_known :
    assert property (disable iff (!rst_n) init_done |-> !$isunknown(maint_valid[lane]));
    a_maint_held :
    assert property (disable iff (!rst_n)
        init_done && maint_valid[lane] && !maint_ready[lane] |=> maint_valid[lane]);
    a_maint_stable :
    assert property (disable iff (!rst_n)
        init_done && maint_valid[lane] && !maint_ready[lane] |=> $stable(
        {maint_cell[lane], maint_tag[lane], maint_charged[lane]}
    ));

    // One count update per count lane and cycle
    a_one_counted :
    assert property (disable iff (!rst_n)
        !(lane_valid[lane] && lane_counted[lane]
          && lane_valid[LANES+lane] && lane_counted[LANES+lane]));
  end

  // Nothing is taken in reset or before the sweep has finished
  a_quiet_in_reset :
  assert property (!rst_n |-> alloc_valid == '0 && drop_ready == '0 && maint_ready == '0);
  a_no_alloc_before_init :
  assert property (disable iff (!rst_n) !init_done |-> alloc_valid == '0);
  a_no_release_before_init :
  assert property (disable iff (!rst_n) !init_done |-> drop_ready == '0 && maint_ready == '0);
  a_init_held :
  assert property (disable iff (!rst_n) init_done |=> init_done);
  a_early_counted :
  assert property (disable iff (!rst_n) !init_done |=>
      rel_early == LANE_COUNT_W'(unsigned'($countones($past(rel_valid)))));
  a_early_only :
  assert property (disable iff (!rst_n) rel_early != '0 |-> $past(rel_valid) != '0 && !$past(init_done));

  // Status
  a_free_count_range :
  assert property (disable iff (!rst_n) free_count <= occ_t'(NUM_CELLS));
  a_pool_empty :
  assert property (disable iff (!rst_n) pool_empty == (init_done && alloc_valid == '0));

  // No cell freed twice
  for (genvar port = 0; port < REL_PORTS; port++) begin : g_port
    a_free_owned :
    assert property (disable iff (!rst_n) free_valid[port] |-> owned[free_cell[port]]);
    for (genvar other = 0; other < port; other++) begin : g_other
      a_free_distinct :
      assert property (disable iff (!rst_n)
          free_valid[port] && free_valid[other] |-> free_cell[port] != free_cell[other]);
    end
  end

  // Two streams never offer one cell, and a new offer on lane 1 comes only while
  // lane 0 has one, so a last cell goes to lane 0
  if (LANES > 1) begin : g_streams
    // Cells handed out plus the free count, which holds the offer registers, make up
    // the pool
    logic [OCC_W:0] owned_total;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        owned_total <= '0;
      end else begin
        owned_total <= owned_total
            + (OCC_W + 1)'(unsigned'($countones(alloc_valid & alloc_ready)))
            - (OCC_W + 1)'(unsigned'($countones(free_valid)));
      end
    end

    a_count :
    assert property (disable iff (!rst_n)
        (OCC_W + 1)'(free_count) + owned_total == (OCC_W + 1)'(NUM_CELLS));
    a_alloc_distinct :
    assert property (disable iff (!rst_n) &alloc_valid |-> alloc_cell[0] != alloc_cell[1]);
    a_last_to_lane_0 :
    assert property (disable iff (!rst_n)
        (!alloc_valid[1] || alloc_ready[1]) ##1 alloc_valid[1] |-> alloc_valid[0]);
  end

endmodule
