// Checker bound into ltm_replica_ids: ids handed out once, returns of ids on loan only,
// and the open count against the reservations
module ltm_replica_ids_check
  import ltm_pkg::*;
#(
    parameter  int unsigned REPLICA_COUNT_W = 4,
    localparam int unsigned AVAILABLE_MAX   = LANES * NUM_PORTS,
    localparam int unsigned AVAILABLE_W     = $clog2(AVAILABLE_MAX + 1),
    localparam int unsigned ID_COUNT_W      = $clog2(NUM_REPLICAS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Reservations of admission
    input logic [AVAILABLE_W-1:0]                      available,
    input logic [      LANES-1:0]                      reserve_valid,
    input logic [      LANES-1:0][REPLICA_COUNT_W-1:0] reserve_count,
    input logic [      LANES-1:0]                      cancel_valid,
    input logic [      LANES-1:0][REPLICA_COUNT_W-1:0] cancel_count,

    // Takes of the lanes and returns of the halves
    input logic     [     LANES-1:0] list_valid,
    input logic     [     LANES-1:0] take_avail,
    input replica_t                  take_id      [ LANES],
    input logic     [     LANES-1:0] take_take,
    input logic     [     LANES-1:0] take_need,
    input logic     [    HALVES-1:0] ret_valid,
    input replica_t                  ret_id       [HALVES],
    input logic     [ID_COUNT_W-1:0] id_free_count
);
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Wide enough for any sum below, so a broken contract cannot wrap
  typedef logic signed [ID_COUNT_W+2:0] tally_t;
  localparam tally_t SATURATION = tally_t'(AVAILABLE_MAX);

  // Scoreboard: ids on loan, and reserved ids not yet taken in all and per lane
  logic   [NUM_REPLICAS-1:0] id_out;
  tally_t                    out_count;
  tally_t                    resv_ids;
  tally_t                    resv_lane        [LANES];
  tally_t                    takes;
  tally_t                    returns;
  tally_t                    reserves;
  tally_t                    open_ids;
  tally_t                    expect_available;

  always_comb begin
    takes    = '0;
    returns  = '0;
    reserves = '0;
    for (int unsigned l = 0; l < LANES; l++) begin
      takes = takes + tally_t'(take_take[l]);
      if (reserve_valid[l]) begin
        reserves = reserves + tally_t'(reserve_count[l]);
      end
    end
    for (int unsigned h = 0; h < HALVES; h++) begin
      returns = returns + tally_t'(ret_valid[h]);
    end
  end

  assign open_ids         = tally_t'(id_free_count) - resv_ids;
  assign expect_available = (open_ids > SATURATION) ? SATURATION : open_ids;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_out    <= '0;
      out_count <= '0;
      resv_ids  <= '0;
      for (int unsigned l = 0; l < LANES; l++) begin
        resv_lane[l] <= '0;
      end
    end else begin
      tally_t ids;

      for (int unsigned l = 0; l < LANES; l++) begin
        if (take_take[l]) begin
          id_out[take_id[l]] <= 1'b1;
        end
      end
      for (int unsigned h = 0; h < HALVES; h++) begin
        if (ret_valid[h]) begin
          id_out[ret_id[h]] <= 1'b0;
        end
      end
      out_count <= out_count + takes - returns;

      ids = resv_ids + reserves - takes;
      for (int unsigned l = 0; l < LANES; l++) begin
        if (cancel_valid[l]) begin
          ids = ids - tally_t'(cancel_count[l]);
        end
      end
      resv_ids <= ids;

      // A lane's replicator appends only its own lane's packets
      for (int unsigned l = 0; l < LANES; l++) begin
        tally_t lane_ids;
        lane_ids = resv_lane[l] - tally_t'(take_take[l]);
        if (reserve_valid[l]) begin
          lane_ids = lane_ids + tally_t'(reserve_count[l]);
        end
        if (cancel_valid[l]) begin
          lane_ids = lane_ids - tally_t'(cancel_count[l]);
        end
        resv_lane[l] <= lane_ids;
      end
    end
  end

  a_known :
  assert property (!$isunknown({available, take_avail}));
  a_ids_conserved :
  assert property (tally_t'(id_free_count) + out_count == tally_t'(NUM_REPLICAS));
  a_takes_reserved :
  assert property (resv_ids >= 0);
  a_available_exact :
  assert property (tally_t'(available) == expect_available);

  // Reservations of both lanes together fit the count of their cycle, because lane 1
  // counts lane 0's packet at its largest charge
  a_reserves_fit :
  assert property (reserves <= tally_t'(available));

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    a_reserve_size :
    assert property (reserve_valid[l] |-> reserve_count[l] >= REPLICA_COUNT_W'(2'd2)
        && reserve_count[l] <= REPLICA_COUNT_W'(NUM_PORTS));
    a_take_offered :
    assert property (take_take[l] |-> take_avail[l]);
    a_lane_takes_reserved :
    assert property (resv_lane[l] >= 0);
    a_id_fresh :
    assert property (take_take[l] |-> !id_out[take_id[l]]);
    a_id_known :
    assert property (take_avail[l] |-> !$isunknown(take_id[l]));
    // A lane alone in needing an id is offered one whenever a list has one
    a_lone_need_served :
    assert property (take_need[l] && $countones(
        take_need
    ) == 1 && list_valid != '0 |-> take_avail[l]);
  end

  for (genvar h = 0; h < HALVES; h++) begin : g_half
    a_return_held :
    assert property (ret_valid[h] |-> id_out[ret_id[h]]);
  end

  if (LANES > 1) begin : g_pairs
    a_takes_differ :
    assert property (&take_take |-> take_id[0] != take_id[1]);
    a_returns_differ :
    assert property (&ret_valid |-> ret_id[0] != ret_id[1]);
  end

endmodule
