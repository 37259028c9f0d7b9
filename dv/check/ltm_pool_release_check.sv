// Release counts of ltm_cell_pool on a watched cell: freed exactly at its last release
module ltm_pool_release_check
  import ltm_pkg::*;
#(
    localparam int unsigned REL_PORTS = 2
) (
    input logic              clk,
    input logic              rst_n,
    input logic              init_done,
    input logic              rel_valid,
    input cell_t             rel_cell,
    input logic  [REL_PORTS-1:0] lane_valid,
    input logic  [REL_PORTS-1:0] lane_counted,
    input cell_t             lane_cell   [REL_PORTS],
    input tag_t              lane_tag    [REL_PORTS],
    input logic              drop_held,
    input logic              grant_drop,
    input logic  [REL_PORTS-1:0] free_valid,
    input cell_t             free_cell   [REL_PORTS]
);

  // Watched cell, drawn at reset, and its counted releases since it was last freed
  cell_t                watch;
  logic  [RCOUNT_W-1:0] seen;
  logic  [   REL_PORTS-1:0] arrive;
  logic  [   REL_PORTS-1:0] final_arrive;
  logic  [   REL_PORTS-1:0] watch_freed;

  for (genvar lane = 0; lane < REL_PORTS; lane++) begin : g_lane
    assign arrive[lane] = lane_valid[lane] && lane_cell[lane] == watch;
    assign final_arrive[lane] = arrive[lane]
        && (!lane_counted[lane] || seen == lane_tag[lane].rcount_m1);
    assign watch_freed[lane] = free_valid[lane] && free_cell[lane] == watch;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch <= cell_t'($urandom_range(NUM_CELLS - 1));
      seen  <= '0;
    end else if (final_arrive != '0) begin
      seen <= '0;
    end else if ((arrive & lane_counted) != '0) begin
      seen <= seen + 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Freed by its last release only, exactly two cycles after that release enters the
  // release-count pipeline, and once
  a_free_last_0 :
  assert property (watch_freed[0] |-> $past(final_arrive[0], 2));
  a_free_last_1 :
  assert property (watch_freed[1] |-> $past(final_arrive[1], 2));
  a_final_frees_0 :
  assert property (final_arrive[0] |-> ##2 watch_freed[0]);
  a_final_frees_1 :
  assert property (final_arrive[1] |-> ##2 watch_freed[1]);
  a_free_once :
  assert property (watch_freed != '1);

  // Releases reach the pipeline: the egress port in the next cycle, a held drop within
  // one cycle, as drops are never counted
  a_egress_to_lane :
  assert property (rel_valid && init_done |=> lane_valid[0] && lane_cell[0] == $past(rel_cell));
  a_drop_wait :
  assert property (drop_held && !grant_drop |=> grant_drop);

endmodule
