// Release counts of ltm_cell_pool on a watched cell: freed exactly at its last release
module ltm_pool_release_check
  import ltm_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  init_done,
    input logic  [    LANES-1:0] rel_valid,
    input cell_t [    LANES-1:0] rel_cell,
    input logic  [REL_PORTS-1:0] lane_valid,
    input logic  [REL_PORTS-1:0] lane_counted,
    input cell_t                 lane_cell   [REL_PORTS],
    input tag_t                  lane_tag    [REL_PORTS],
    input logic  [    LANES-1:0] drop_held,
    input logic  [    LANES-1:0] grant_drop,
    input logic  [REL_PORTS-1:0] free_valid,
    input cell_t                 free_cell   [REL_PORTS]
);

  // Watched cell, drawn at reset, and its counted releases since it was last
  // freed. Releases of one cycle count in the order of the count lanes, and count
  // lane r takes egress lane r and internal port r, never both counted in a cycle.
  // So the order is egress lane 0, internal port 0, egress lane 1, internal port 1.
  cell_t                 watch;
  logic  [ RCOUNT_W-1:0] seen;
  logic  [REL_PORTS-1:0] arrive;
  logic  [REL_PORTS-1:0] final_arrive;
  logic  [REL_PORTS-1:0] watch_freed;
  logic  [ RCOUNT_W-1:0] seen_next;

  function automatic int unsigned port_in_order(input int unsigned index);
    return (index % 2) * LANES + index / 2;
  endfunction

  always_comb begin
    seen_next = seen;
    for (int unsigned index = 0; index < REL_PORTS; index++) begin
      arrive[port_in_order(index)] = lane_valid[port_in_order(index)] &&
          lane_cell[port_in_order(index)] == watch;
      final_arrive[port_in_order(index)] = arrive[port_in_order(index)] &&
          (!lane_counted[port_in_order(index)] ||
           seen_next == lane_tag[port_in_order(index)].rcount_m1);
      if (final_arrive[port_in_order(index)]) begin
        seen_next = '0;
      end else if (arrive[port_in_order(index)] && lane_counted[port_in_order(index)]) begin
        seen_next = seen_next + 1'b1;
      end
    end
  end

  for (genvar port = 0; port < REL_PORTS; port++) begin : g_lane
    assign watch_freed[port] = free_valid[port] && free_cell[port] == watch;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch <= cell_t'($urandom_range(NUM_CELLS - 1));
      seen  <= '0;
    end else begin
      seen <= seen_next;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Freed by its last release only, exactly two cycles after that release enters the
  // release-count pipeline, and once
  for (genvar port = 0; port < REL_PORTS; port++) begin : g_port
    a_free_last :
    assert property (watch_freed[port] |-> $past(final_arrive[port], 2));
    a_final_frees :
    assert property (final_arrive[port] |-> ##2 watch_freed[port]);
  end
  a_free_once :
  assert property ($onehot0(watch_freed));

  // Releases reach the pipeline: an egress lane in the next cycle, a held drop within
  // one cycle, as drops are never counted
  for (genvar lane = 0; lane < LANES; lane++) begin : g_egress
    a_egress_to_lane :
    assert property (rel_valid[lane] && init_done |=> lane_valid[lane] && lane_cell[lane] == $past(
        rel_cell[lane]
    ));
    a_drop_wait :
    assert property (drop_held[lane] && !grant_drop[lane] |=> grant_drop[lane]);
  end

endmodule
