// Checker bound into ltm_cell_pool
module ltm_cell_pool_check
  import ltm_pkg::*;
#(
    localparam int unsigned REL_PORTS = 2
) (
    input logic              clk,
    input logic              rst_n,
    input logic              alloc_valid,
    input logic              alloc_ready,
    input cell_t             alloc_cell,
    input logic              rel_valid,
    input logic              init_done,
    input logic              rel_early,
    input logic              pool_empty,
    input occ_t              free_count,
    input logic              drop_valid,
    input logic              drop_ready,
    input cell_t             drop_cell,
    input tag_t              drop_tag,
    input logic              drop_charged,
    input logic              maint_valid,
    input logic              maint_ready,
    input cell_t             maint_cell,
    input tag_t              maint_tag,
    input logic              maint_charged,
    input logic  [REL_PORTS-1:0] lane_valid,
    input logic  [REL_PORTS-1:0] lane_counted,
    input logic  [REL_PORTS-1:0] free_valid,
    input cell_t             free_cell    [REL_PORTS]
);

  // Cells handed out and not yet back in the free list
  logic owned[NUM_CELLS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned index = 0; index < NUM_CELLS; index++) begin
        owned[index] <= 1'b0;
      end
    end else begin
      if (alloc_valid && alloc_ready) begin
        owned[alloc_cell] <= 1'b1;
      end
      for (int unsigned lane = 0; lane < REL_PORTS; lane++) begin
        if (free_valid[lane]) begin
          owned[free_cell[lane]] <= 1'b0;
        end
      end
    end
  end

  // Allocation handshake
  a_alloc_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(alloc_valid));
  a_alloc_cell_known :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !$isunknown(alloc_cell));
  a_alloc_held :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid && !alloc_ready |=> alloc_valid);
  a_alloc_stable :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid && !alloc_ready |=> $stable(
      alloc_cell
  ));

  // Nothing is taken in reset or before the sweep has finished
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !alloc_valid && !drop_ready && !maint_ready);
  a_no_alloc_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !alloc_valid);
  a_no_release_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !drop_ready && !maint_ready);
  a_init_held :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done);
  a_early_counted :
  assert property (@(posedge clk) disable iff (!rst_n) rel_valid && !init_done |=> rel_early);
  a_early_only :
  assert property (@(posedge clk) disable iff (!rst_n) rel_early |-> $past(
      rel_valid
  ) && !$past(
      init_done
  ));

  // Status
  a_free_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) free_count <= occ_t'(NUM_CELLS));
  a_pool_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pool_empty == (init_done && !alloc_valid));

  // Internal sources hold a release until it is taken
  a_drop_known :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |-> !$isunknown(drop_valid));
  a_drop_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done && drop_valid && !drop_ready |=> drop_valid);
  a_drop_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done && drop_valid && !drop_ready |=> $stable(
      {drop_cell, drop_tag, drop_charged}
  ));
  a_maint_known :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |-> !$isunknown(maint_valid));
  a_maint_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done && maint_valid && !maint_ready |=> maint_valid);
  a_maint_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done && maint_valid && !maint_ready |=> $stable(
      {maint_cell, maint_tag, maint_charged}
  ));

  // One count update per cycle
  a_one_counted :
  assert property (@(posedge clk) disable iff (!rst_n) !(&(lane_valid & lane_counted)));

  // No cell handed out twice or freed twice
  a_alloc_not_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && alloc_ready |-> !owned[alloc_cell]);
  a_free_owned_0 :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid[0] |-> owned[free_cell[0]]);
  a_free_owned_1 :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid[1] |-> owned[free_cell[1]]);
  a_free_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      &free_valid |-> free_cell[0] != free_cell[1]);

endmodule
