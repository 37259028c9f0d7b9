// Checker bound into ltm_scheduler
module ltm_scheduler_check
  import ltm_pkg::*;
#(
    parameter int unsigned HALF = 0
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     slot_valid,
    input port_t                    slot_port,
    input logic                     pop_valid,
    input queue_t                   pop_queue,
    input tier_e                    pop_tier,
    input logic                     done_valid,
    input queue_t                   done_queue,
    input tier_e                    done_tier,
    input logic   [      LANES-1:0] app_valid,
    input queue_t [      LANES-1:0] app_queue,
    input logic   [  NUM_PORTS-1:0] up,
    input logic   [ NUM_QUEUES-1:0] drain,
    input logic   [HALF_QUEUES-1:0] paused,
    input logic   [HALF_QUEUES-1:0] has_packet,
    input logic   [HALF_QUEUES-1:0] one_packet,
    input logic   [      OCC_W-1:0] packets   [HALF_QUEUES],
    input logic   [ NUM_QUEUES-1:0] inflight,
    input logic   [HALF_QUEUES-1:0] strict,
    input logic   [HALF_QUEUES-1:0] guar_ok,
    input logic   [HALF_QUEUES-1:0] queue_open,
    input logic   [ HALF_PORTS-1:0] port_open,
    input logic   [ NUM_QUEUES-1:0] due
);
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Queues of this half by local index: port number divided by HALVES, then the class
  function automatic queue_t half_queue(input int unsigned index);
    return queue_t'(((index / NUM_CLASSES) * HALVES + HALF) * NUM_CLASSES + index % NUM_CLASSES);
  endfunction

  function automatic int unsigned queue_index(input queue_t queue);
    return (32'(queue) / NUM_CLASSES / HALVES) * NUM_CLASSES + 32'(queue) % NUM_CLASSES;
  endfunction

  function automatic logic own_queue(input queue_t queue);
    return HALVES == 1 || 32'(port_of_queue(queue)) % HALVES == HALF;
  endfunction

  function automatic logic [NUM_QUEUES-1:0] own_queues();
    logic [NUM_QUEUES-1:0] queues;
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      queues[q] = own_queue(queue_t'(q));
    end
    return queues;
  endfunction

  logic   [        HALF_QUEUES-1:0] drain_local;
  logic   [        HALF_QUEUES-1:0] inflight_local;
  logic   [        HALF_QUEUES-1:0] due_local;
  logic   [$clog2(HALF_QUEUES)-1:0] pop_index;

  // Values of the previous cycles
  logic                             rst_n_last;
  logic                             pop_valid_last;
  queue_t                           pop_queue_last;
  tier_e                            pop_tier_last;
  logic                             slot_valid_last;
  port_t                            slot_port_last;
  logic                             slot_valid_at_pick;
  port_t                            slot_port_at_pick;
  logic   [          NUM_PORTS-1:0] up_last;
  logic   [        HALF_QUEUES-1:0] drain_last;
  logic   [        HALF_QUEUES-1:0] paused_last;
  logic   [          NUM_PORTS-1:0] up_at_pick;
  logic   [        HALF_QUEUES-1:0] drain_at_pick;
  logic   [        HALF_QUEUES-1:0] paused_at_pick;

  // Eligibility per tier as stage 1 sees it, and two cycles later at the pop
  logic   [        HALF_QUEUES-1:0] avail;
  logic   [        HALF_QUEUES-1:0] shaper_ok;
  logic   [        HALF_QUEUES-1:0] eligible;
  logic   [        HALF_QUEUES-1:0] strict_eligible;
  logic   [        HALF_QUEUES-1:0] guar_eligible;
  logic   [        HALF_QUEUES-1:0] eligible_last;
  logic   [        HALF_QUEUES-1:0] strict_eligible_last;
  logic   [        HALF_QUEUES-1:0] guar_eligible_last;
  logic   [        HALF_QUEUES-1:0] shaper_ok_last;
  logic   [        HALF_QUEUES-1:0] strict_last;
  logic   [        HALF_QUEUES-1:0] due_last;
  logic   [        HALF_QUEUES-1:0] inflight_last;
  logic   [        HALF_QUEUES-1:0] eligible_at_pick;
  logic   [        HALF_QUEUES-1:0] strict_eligible_at_pick;
  logic   [        HALF_QUEUES-1:0] guar_eligible_at_pick;
  logic   [        HALF_QUEUES-1:0] shaper_ok_at_pick;
  logic   [        HALF_QUEUES-1:0] strict_at_pick;
  logic   [        HALF_QUEUES-1:0] due_at_pick;
  logic   [        HALF_QUEUES-1:0] inflight_at_pick;

  // Queues of the pop's port, and those of a higher class
  logic   [        HALF_QUEUES-1:0] port_mask;
  logic   [        HALF_QUEUES-1:0] higher_mask;
  logic                             pick_tier;

  always_comb begin
    for (int unsigned q = 0; q < HALF_QUEUES; q++) begin
      port_t p;
      p = port_of_queue(half_queue(q));
      drain_local[q] = drain[half_queue(q)];
      inflight_local[q] = inflight[half_queue(q)];
      due_local[q] = due[half_queue(q)];
      avail[q] = has_packet[q] && !(pop_valid && pop_queue == half_queue(q) && one_packet[q]);
      shaper_ok[q] = queue_open[q] && port_open[q/NUM_CLASSES];
      eligible[q] = avail[q] && !paused[q] && !drain_local[q] && up[p] && shaper_ok[q];
      strict_eligible[q] = eligible[q] && strict[q];
      guar_eligible[q] = eligible[q] && !strict[q] && guar_ok[q];
      port_mask[q] = p == port_of_queue(pop_queue);
      higher_mask[q] = port_mask[q] && half_queue(q) > pop_queue;
    end
    pick_tier = pop_valid && !maint_tier(pop_tier);
    pop_index = $bits(pop_index)'(queue_index(pop_queue));
  end

  always_ff @(posedge clk) begin
    eligible_last           <= eligible;
    strict_eligible_last    <= strict_eligible;
    guar_eligible_last      <= guar_eligible;
    shaper_ok_last          <= shaper_ok;
    strict_last             <= strict;
    due_last                <= due_local;
    inflight_last           <= inflight_local;
    eligible_at_pick        <= eligible_last;
    strict_eligible_at_pick <= strict_eligible_last;
    guar_eligible_at_pick   <= guar_eligible_last;
    shaper_ok_at_pick       <= shaper_ok_last;
    strict_at_pick          <= strict_last;
    due_at_pick             <= due_last;
    inflight_at_pick        <= inflight_last;
  end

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
    drain_last         <= drain_local;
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
  assert property (pop_valid |-> pop_tier inside {TIER_STRICT, TIER_GUAR, TIER_DWRR, TIER_MAINT,
                                                 TIER_AGE});
  a_pop_own_half :
  assert property (pop_valid |-> own_queue(pop_queue));
  a_pop_has_packet :
  assert property (pop_valid |-> has_packet[pop_index]);
  a_pop_spacing :
  assert property (pop_valid && pop_valid_last |-> pop_queue != pop_queue_last);

  // A pop follows its port's slot by two cycles, with the state seen then
  a_pop_in_own_slot :
  assert property (pop_valid |-> slot_valid_at_pick && slot_port_at_pick == port_of_queue(
      pop_queue
  ));
  a_pick_port_up :
  assert property (pick_tier |-> up_at_pick[port_of_queue(pop_queue)]);
  a_pick_not_paused :
  assert property (pick_tier |-> !paused_at_pick[pop_index]);
  a_pick_not_draining :
  assert property (pick_tier |-> !drain_at_pick[pop_index]);
  a_pick_eligible :
  assert property (pick_tier |-> eligible_at_pick[pop_index]);
  a_maint_draining :
  assert property (pop_valid && pop_tier == TIER_MAINT |-> drain_at_pick[pop_index]);

  // Shapers: neither the queue's nor its port's bucket negative when stage 1 looked
  a_pick_shaper_open :
  assert property (pick_tier |-> shaper_ok_at_pick[pop_index]);

  // Tier rules: strict first and highest class first, then guarantee, then DWRR
  a_strict_class :
  assert property (pop_valid && pop_tier == TIER_STRICT |-> strict_at_pick[pop_index]);
  a_strict_highest :
  assert property (pop_valid && pop_tier == TIER_STRICT |->
                   (strict_eligible_at_pick & higher_mask) == '0);
  a_guar_no_strict :
  assert property (pop_valid && pop_tier == TIER_GUAR |->
                   (strict_eligible_at_pick & port_mask) == '0);
  a_guar_credit :
  assert property (pop_valid && pop_tier == TIER_GUAR |-> guar_eligible_at_pick[pop_index]);
  a_dwrr_not_strict :
  assert property (pop_valid && pop_tier == TIER_DWRR |-> !strict_at_pick[pop_index]);
  a_dwrr_last :
  assert property (pop_valid && pop_tier == TIER_DWRR |->
                   ((strict_eligible_at_pick | guar_eligible_at_pick) & port_mask) == '0);

  // Aging pops: due when stage 1 looked, and no other pop of the queue in the pipeline
  a_age_due :
  assert property (pop_valid && pop_tier == TIER_AGE |-> due_at_pick[pop_index]);
  a_age_not_in_flight :
  assert property (pop_valid && pop_tier == TIER_AGE |-> !inflight_at_pick[pop_index]
                   && !(pop_valid_last && pop_queue_last == pop_queue));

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
  a_inflight_own_half :
  assert property ((inflight & ~own_queues()) == '0);
  a_done_own_half :
  assert property (done_valid |-> own_queue(done_queue));

  // Append reports
  a_app_known :
  assert property (!$isunknown(app_valid));
  a_app_queue_known :
  assert property (app_valid != '0 |-> !$isunknown(app_queue));

  // Registered flags against the packet counts
  for (genvar q = 0; q < HALF_QUEUES; q++) begin : g_queue
    a_has_packet_flag :
    assert property (has_packet[q] == (packets[q] != '0));
    a_one_packet_flag :
    assert property (one_packet[q] == (packets[q] == OCC_W'(1'b1)));
    a_count_no_wrap :
    assert property (packets[q] != '1);
  end
endmodule

