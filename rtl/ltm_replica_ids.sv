// Replica id list shared by the multicast replicators of all lanes. Ids go out to each
// lane's replicator on its take interface and come back from the dequeue halves when their
// replica nodes are popped. The two-lane build splits the ids over two free lists by their
// top bit so that two ids can leave in one cycle, and a lone ready id goes to the lane that
// needs one, in turns when both do. We also keep admission's count of free ids that are
// not reserved.
module ltm_replica_ids
  import ltm_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
          ltm_replica_if.repl     replica,
          ltm_replica_take_if.ids take   [ LANES],
          ltm_id_return_if.ids    ret    [HALVES]
);

  localparam int unsigned LISTS = LANES;
  localparam int unsigned LIST_IDS = NUM_REPLICAS / LISTS;
  localparam int unsigned LIST_W = REPLICA_W - LANE_W * (LISTS - 1);
  localparam int unsigned LIST_COUNT_W = $clog2(LIST_IDS + 1);
  localparam int unsigned PUSH_PORTS = 2;
  localparam int unsigned REPLICA_COUNT_W = replica.REPLICA_COUNT_W;
  localparam int unsigned AVAILABLE_W = replica.AVAILABLE_W;
  localparam int unsigned ID_COUNT_W = $clog2(NUM_REPLICAS + 1);
  localparam int unsigned DELTA_W = REPLICA_COUNT_W + 2;

  // The count that admission sees saturates at what the packets of one cycle can take, or
  // at the pool size where that is smaller, so the limit always fits the width of the open
  // count.
  localparam int unsigned AVAILABLE_LIMIT =
      (NUM_REPLICAS < replica.AVAILABLE_MAX) ? NUM_REPLICAS : replica.AVAILABLE_MAX;

  typedef logic [ID_COUNT_W-1:0] id_count_t;
  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic [LIST_W-1:0] entry_t;

  function automatic logic list_of(input replica_t id);
    return (LISTS > 1) && id[REPLICA_W-1];
  endfunction

  // Returns and takes as plain vectors
  logic      [HALVES-1:0] ret_valid;
  replica_t               ret_id        [HALVES];
  logic      [ LANES-1:0] lane_take;
  logic      [ LANES-1:0] lane_need;
  logic      [ LANES-1:0] lane_avail;
  replica_t               lane_id       [ LANES];

  // Free lists
  logic      [ LISTS-1:0] list_valid;
  logic      [ LISTS-1:0] list_pop;
  replica_t               list_id       [ LISTS];
  id_count_t              id_free_count;

  // Ids open to admission
  id_count_t              id_open;
  id_count_t              id_open_next;
  delta_t                 id_delta;

  for (genvar h = 0; h < HALVES; h++) begin : g_ret
    assign ret_valid[h] = ret[h].valid;
    assign ret_id[h]    = ret[h].id;
  end

  for (genvar l = 0; l < LANES; l++) begin : g_take
    assign lane_take[l]  = take[l].take;
    assign lane_need[l]  = take[l].need;
    assign take[l].avail = lane_avail[l];
    assign take[l].id    = lane_id[l];
  end

  // One free list per lane, each holding its own share of the ids
  logic [LIST_COUNT_W-1:0] list_free[LISTS];

  for (genvar k = 0; k < LISTS; k++) begin : g_list
    logic   [PUSH_PORTS-1:0] push_valid;
    entry_t                  push_entry [PUSH_PORTS];
    entry_t                  pop_entry;

    for (genvar h = 0; h < PUSH_PORTS; h++) begin : g_push
      if (h < HALVES) begin : g_half
        assign push_valid[h] = ret_valid[h] && list_of(ret_id[h]) == (k != 0);
        assign push_entry[h] = ret_id[h][LIST_W-1:0];
      end else begin : g_unused
        assign push_valid[h] = 1'b0;
        assign push_entry[h] = '0;
      end
    end

    ltm_free_list #(
        .WIDTH(LIST_W),
        .COUNT(LIST_IDS)
    ) u_list (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(push_valid),
        .push_entry(push_entry),
        .pop_valid (list_valid[k]),
        .pop_ready (list_pop[k]),
        .pop_entry (pop_entry),
        .free_count(list_free[k])
    );

    assign list_id[k] = replica_t'(k * LIST_IDS) | replica_t'(pop_entry);
  end

  always_comb begin
    id_free_count = '0;
    for (int unsigned k = 0; k < LISTS; k++) begin
      id_free_count = id_free_count + id_count_t'(list_free[k]);
    end
  end

  // Offers to the lanes
  if (LANES == 1) begin : g_one_lane
    assign lane_avail[0] = list_valid[0];
    assign lane_id[0]    = list_id[0];
    assign list_pop[0]   = lane_take[0];
  end else begin : g_two_lanes
    logic lone;
    logic lone_list;
    lane_t lone_lane;
    logic turn;
    logic source[LANES];

    assign lone      = list_valid[0] ^ list_valid[1];
    assign lone_list = list_valid[1];

    always_comb begin
      if (&lane_need) begin
        lone_lane = turn;
      end else begin
        lone_lane = lane_need[1];
      end
    end

    for (genvar l = 0; l < LANES; l++) begin : g_offer
      assign source[l]     = lone ? lone_list : (l != 0);
      assign lane_avail[l] = (&list_valid) || (lone && lone_lane == lane_t'(l));
      assign lane_id[l]    = list_id[source[l]];
    end

    for (genvar k = 0; k < LISTS; k++) begin : g_pop
      assign list_pop[k] = (&list_valid) ? lane_take[k]
          : lone && lone_list == (k != 0) && lane_take[lone_lane];
    end

    // The lane holding the turn keeps it until it takes the lone id, so a lane with
    // unicast appends in the cycles it is offered one cannot lose its place for good.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        turn <= 1'b0;
      end else if (lone && (&lane_need) && lane_take[turn]) begin
        turn <= ~turn;
      end
    end
  end

  // Ids open to admission. An appended replica spends an id that was reserved, so
  // it leaves the open count alone.
  always_comb begin
    id_delta = '0;
    for (int unsigned h = 0; h < HALVES; h++) begin
      id_delta = id_delta + delta_t'(ret_valid[h]);
    end
    for (int unsigned l = 0; l < LANES; l++) begin
      if (replica.cancel_valid[l]) begin
        id_delta = id_delta + delta_t'(replica.cancel_count[l]);
      end
      if (replica.reserve_valid[l]) begin
        id_delta = id_delta - delta_t'(replica.reserve_count[l]);
      end
    end
    // The delta is cut to the count width at the proof size, where it is wider. The sum
    // stays within 0 to NUM_REPLICAS, so the wrap is exact.
    id_open_next = id_open + $unsigned(ID_COUNT_W'(id_delta));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_open           <= id_count_t'(NUM_REPLICAS);
      replica.available <= AVAILABLE_W'(AVAILABLE_LIMIT);
    end else begin
      id_open <= id_open_next;
      if (id_open_next >= id_count_t'(AVAILABLE_LIMIT)) begin
        replica.available <= AVAILABLE_W'(AVAILABLE_LIMIT);
      end else begin
        replica.available <= AVAILABLE_W'(id_open_next);
      end
    end
  end

endmodule
