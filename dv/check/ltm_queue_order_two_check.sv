// Pop order across the sub-queues of one half, checked on every pop of the two-lane build
// Bound in the two-lane build only, so the one-lane build leaves the module unused
`ifndef LTM_TWO_LANE
`pragma diagnostic ignore="-Wunused-def"
`endif
module ltm_queue_order_two_check
  import ltm_pkg::*;
#(
    parameter int unsigned HALF    = 0,
    parameter int unsigned COUNT_W = 15,
    parameter int unsigned STAMP_W = 16
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic   [     LANES-1:0] link_app_valid,
    input queue_t [     LANES-1:0] link_app_queue,
    input node_t  [     LANES-1:0] link_app_node,
    input logic                    pop_valid,
    input queue_t                  pop_queue,
    input lane_t                   pop_lane,
    input logic                    done_valid,
    input queue_t                  done_queue,
    input node_t                   done_node,
    input lane_t                   done_lane,
    input logic   [     LANES-1:0] app_valid,
    input queue_t [     LANES-1:0] app_queue,
    // Only the other half's empty flags are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic   [NUM_QUEUES-1:0] empty,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   [   COUNT_W-1:0] count       [LANES][HALF_QUEUES],
    input logic   [   STAMP_W-1:0] head_stamp  [LANES][HALF_QUEUES]
);

  // Append numbers count on without wrapping, so they do not share the stamps' width
  typedef logic [31:0] order_t;
  typedef logic [STAMP_W-1:0] stamp_t;

  localparam int unsigned LOCAL_W = $clog2(HALF_QUEUES);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [LOCAL_W-1:0] local_t;

  function automatic local_t local_of(input queue_t queue_id);
    if (HALVES > 1) begin
      return local_t'({queue_id[QUEUE_W-1:CLASS_W+1], queue_id[CLASS_W-1:0]});
    end
    return local_t'(queue_id);
  endfunction

  function automatic order_t appends_to(input queue_t queue_id);
    order_t appends;
    appends = '0;
    for (int unsigned l = 0; l < LANES; l++) begin
      appends += order_t'(link_app_valid[l] && link_app_queue[l] == queue_id);
    end
    return appends;
  endfunction

  // Appends and pops of each queue in this half, and each queued node's number, queue
  // and lane. Lane 0's append of a cycle comes before lane 1's.
  order_t appended[NUM_QUEUES];
  order_t popped  [NUM_QUEUES];
  order_t node_order[NUM_NODES];
  queue_t node_queue[NUM_NODES];
  lane_t  node_lane [NUM_NODES];
  logic   node_in   [NUM_NODES];
  order_t expect_order;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned node = 0; node < NUM_NODES; node++) begin
        node_in[node] <= 1'b0;
      end
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        appended[q] <= '0;
        popped[q]   <= '0;
      end
    end else begin
      if (done_valid) begin
        node_in[done_node] <= 1'b0;
      end
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        appended[q] <= appended[q] + appends_to(queue_t'(q));
      end
      if (pop_valid) begin
        popped[pop_queue] <= popped[pop_queue] + 1'b1;
      end
      for (int unsigned l = 0; l < LANES; l++) begin
        if (link_app_valid[l]) begin
          node_in[link_app_node[l]]    <= 1'b1;
          node_queue[link_app_node[l]] <= link_app_queue[l];
          node_lane[link_app_node[l]]  <= lane_t'(l);
          node_order[link_app_node[l]] <= appended[link_app_queue[l]] + order_t'(l > 0
              && link_app_valid[0] && link_app_queue[0] == link_app_queue[l]);
        end
      end
    end
    if (pop_valid) begin
      expect_order <= popped[pop_queue];
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Every pop returns the oldest packet of its queue, in append order over both lanes,
  // from the sub-queue of the lane that appended it
  a_pop_queued :
  assert property (done_valid |-> node_in[done_node]);
  a_pop_queue :
  assert property (done_valid |-> done_queue == node_queue[done_node]);
  a_pop_oldest :
  assert property (done_valid |-> node_order[done_node] == expect_order);
  a_pop_lane :
  assert property (done_valid |-> done_lane == node_lane[done_node]);

  // Queues of the other half read empty
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_other
    if (half_of_queue(queue_t'(q)) != half_t'(HALF)) begin : g_empty
      a_other_empty :
      assert property (empty[q]);
    end
  end

  // Counts of the cases the proof names over the whole run, printed at its end
  local_t pop_local;
  logic   double_append;
  logic   double_pop;
  logic   lane_switch;
  logic   stamp_wrap;
  logic   both_heads;
  lane_t  last_lane[NUM_QUEUES];
  stamp_t taken_stamp;
  stamp_t other_stamp;
  int unsigned pops_checked;
  int unsigned double_appends;
  int unsigned double_pops;
  int unsigned lane_switches;
  int unsigned stamp_wraps;

  assign pop_local = local_of(pop_queue);
  assign double_append = LANES > 1 && &app_valid && app_queue[0] == app_queue[LANES-1];
  assign double_pop = double_append && pop_valid && pop_queue == app_queue[0]
      && count[0][pop_local] + count[LANES-1][pop_local] == count_t'(1);
  assign lane_switch = done_valid && done_lane != last_lane[done_queue];
  assign both_heads = LANES > 1 && count[0][pop_local] != '0 && count[LANES-1][pop_local] != '0;
  assign taken_stamp = head_stamp[pop_lane][pop_local];
  assign other_stamp = head_stamp[LANES-1-32'(pop_lane)][pop_local];
  assign stamp_wrap = pop_valid && both_heads && taken_stamp > other_stamp;

  // The counts run over every reset of the run
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        last_lane[q] <= '0;
      end
    end else begin
      pops_checked   <= pops_checked + 32'(done_valid);
      double_appends <= double_appends + 32'(double_append);
      double_pops    <= double_pops + 32'(double_pop);
      lane_switches  <= lane_switches + 32'(lane_switch);
      stamp_wraps    <= stamp_wraps + 32'(stamp_wrap);
      if (done_valid) begin
        last_lane[done_queue] <= done_lane;
      end
    end
  end

  final begin
    $display("queue order half %0d: %0d pops checked, %0d double appends, %0d with a pop of the one-packet queue, %0d lane changes, %0d pops across the stamp wrap",
             HALF, pops_checked, double_appends, double_pops, lane_switches, stamp_wraps);
  end

endmodule
