// Checker bound into ltm_scheduler
module ltm_scheduler_check
  import ltm_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    slot_valid,
    input port_t                   slot_port,
    input logic                    pop_valid,
    input queue_t                  pop_queue,
    input tier_e                   pop_tier,
    input logic                    done_valid,
    input queue_t                  done_queue,
    input tier_e                   done_tier,
    input logic                    app_valid,
    input queue_t                  app_queue,
    input logic   [ NUM_PORTS-1:0] up,
    input logic   [NUM_QUEUES-1:0] drain,
    input logic   [NUM_QUEUES-1:0] paused,
    input logic   [NUM_QUEUES-1:0] has_packet,
    input logic   [NUM_QUEUES-1:0] one_packet,
    input logic   [     OCC_W-1:0] packets   [NUM_QUEUES],
    input logic   [NUM_QUEUES-1:0] inflight
);
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Values of the previous cycles
  logic                    rst_n_last;
  logic                    pop_valid_last;
  queue_t                  pop_queue_last;
  tier_e                   pop_tier_last;
  logic                    slot_valid_last;
  port_t                   slot_port_last;
  logic                    slot_valid_at_pick;
  port_t                   slot_port_at_pick;
  logic   [ NUM_PORTS-1:0] up_last;
  logic   [NUM_QUEUES-1:0] drain_last;
  logic   [NUM_QUEUES-1:0] paused_last;
  logic   [ NUM_PORTS-1:0] up_at_pick;
  logic   [NUM_QUEUES-1:0] drain_at_pick;
  logic   [NUM_QUEUES-1:0] paused_at_pick;

  always_ff @(posedge clk) begin
    rst_n_last         <= rst_n;
    pop_valid_last     <= pop_valid;
    pop_queue_last     <= pop_queue;
    pop_tier_last      <= pop_tier;
    slot_valid_last    <= slot_valid;
    slot_port_last     <= slot_port;
    slot_valid_at_pick <= slot_valid_last;
    slot_port_at_pick  <= slot_port_last;
    up_last            <= up;
    drain_last         <= drain;
    paused_last        <= paused;
    up_at_pick         <= up_last;
    drain_at_pick      <= drain_last;
    paused_at_pick     <= paused_last;
  end

  // Pop request
  a_pop_known :
  assert property (!$isunknown(pop_valid));
  a_pop_fields_known :
  assert property (pop_valid |-> !$isunknown({pop_queue, pop_tier}));
  a_pop_tier :
  assert property (pop_valid |-> pop_tier == TIER_DWRR || pop_tier == TIER_MAINT);
  a_pop_has_packet :
  assert property (pop_valid |-> has_packet[pop_queue]);
  a_pop_spacing :
  assert property (pop_valid && pop_valid_last |-> pop_queue != pop_queue_last);

  // A pop follows its port's slot by two cycles, with the state seen then
  a_pop_in_own_slot :
  assert property (pop_valid |-> slot_valid_at_pick && slot_port_at_pick == port_of_queue(
      pop_queue
  ));
  a_pick_port_up :
  assert property (pop_valid && pop_tier == TIER_DWRR |-> up_at_pick[port_of_queue(pop_queue)]);
  a_pick_not_paused :
  assert property (pop_valid && pop_tier == TIER_DWRR |-> !paused_at_pick[pop_queue]);
  a_pick_not_draining :
  assert property (pop_valid && pop_tier == TIER_DWRR |-> !drain_at_pick[pop_queue]);
  a_maint_draining :
  assert property (pop_valid && pop_tier == TIER_MAINT |-> drain_at_pick[pop_queue]);

  // The calendar never gives one port two slots in a row
  a_slot_ports_differ :
  assert property (slot_valid && slot_valid_last |-> slot_port != slot_port_last);

  // Queue link answer, exactly one cycle after the pop
  a_done_follows_pop :
  assert property (rst_n_last && pop_valid_last |-> done_valid && done_queue == pop_queue_last
                   && done_tier == pop_tier_last);
  a_no_done_without_pop :
  assert property (rst_n_last && !pop_valid_last |-> !done_valid);

  // In flight from the pop through its answer
  a_inflight_pop :
  assert property (pop_valid |-> inflight[pop_queue]);
  a_inflight_done :
  assert property (done_valid |-> inflight[done_queue]);
  a_inflight_only :
  assert property (inflight != '0 |-> pop_valid || done_valid);

  // Append reports
  a_app_known :
  assert property (!$isunknown(app_valid));
  a_app_queue_known :
  assert property (app_valid |-> !$isunknown(app_queue));

  // Registered flags against the packet counts
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    a_has_packet_flag :
    assert property (has_packet[q] == (packets[q] != '0));
    a_one_packet_flag :
    assert property (one_packet[q] == (packets[q] == OCC_W'(1'b1)));
    a_count_no_wrap :
    assert property (packets[q] != '1);
  end
endmodule

