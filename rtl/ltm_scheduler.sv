// Egress scheduler: one decision per cycle for the port owning the slot.
// Stage 1 reads the registered state of the port's eight queues and forms one candidate
// vector per tier, stage 2 takes the first tier that has a candidate (maintenance or
// aging when due, strict, guaranteed, DWRR) and selects the queue, and stage 3 issues the
// pop. A queue is counted from the append reports and our own pops, so a pick in stage 3
// is seen by the next stage 1 of its port. Returned lengths are charged by the tier of
// the pick, and the same length finishes the commit limit check of the port's next pick.
module ltm_scheduler
  import ltm_pkg::*;
#(
    parameter int unsigned HALF = 0
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                  [NUM_PORTS*NUM_CLASSES-1:0] rx_pause,
          ltm_slot_if.sched                                  slot,
          ltm_queue_if.sched                                 queue,
          ltm_egress_if.sched                                egress,
          ltm_port_if.sched                                  port,
          ltm_sched_cfg_if.sched                             sched_cfg,
          ltm_age_if.sched                                   age,
          ltm_cfg_if.sched                                   cfg
);

  localparam int unsigned PKTS_W = OCC_W;
  localparam int unsigned COMMIT_W = egress.COMMIT_W;
  localparam int unsigned LIMIT_W = COMMIT_W + 1;
  localparam int unsigned ROOM_W = 3;
  localparam logic [CLASS_W-1:0] MAINT_GAP = '1;
  localparam int unsigned INDEX_W = $clog2(HALF_QUEUES);

  typedef logic [HALF_PORT_W-1:0] port_index_t;

  typedef logic [NUM_CLASSES-1:0] class_vec_t;

  // Slot sequence of a half. In the two-lane build each half runs the one-lane sequence
  // with half as many ports as the mode has.
  function automatic breakout_e half_sequence(input breakout_e mode);
    if (LANES == 1) return mode;
    if (mode == MODE_4X100G) return MODE_2X100G;
    if (mode == MODE_8X50G) return MODE_4X50G;
    return MODE_8X25G;
  endfunction

  // Pick-to-emission latency in slots of the port: two cycles to the pop, one to
  // the returned descriptor and two more to its first cell, rounded up to whole
  // slots, plus the slot in which the oldest committed cell leaves.
  function automatic logic [LIMIT_W-1:0] pick_limit(input breakout_e mode);
    case (half_sequence(
        mode
    ))
      MODE_2X100G: return LIMIT_W'(4);
      MODE_4X50G:  return LIMIT_W'(3);
      MODE_8X25G:  return LIMIT_W'(2);
      default:     return LIMIT_W'(2);
    endcase
  endfunction

  // First set bit of the vector at or after start, wrapping
  function automatic logic [CLASS_W-1:0] round_robin(input class_vec_t vec,
                                                     input logic [CLASS_W-1:0] start);
    class_vec_t rotated;
    logic [CLASS_W-1:0] offset;
    logic found;

    for (int unsigned i = 0; i < NUM_CLASSES; i++) begin
      rotated[i] = vec[start+CLASS_W'(i)];
    end
    offset = '0;
    found  = 1'b0;
    for (int unsigned i = 0; i < NUM_CLASSES; i++) begin
      if (rotated[i] && !found) begin
        offset = CLASS_W'(i);
        found  = 1'b1;
      end
    end
    return start + offset;
  endfunction

  // Highest set bit of the vector
  function automatic logic [CLASS_W-1:0] highest(input class_vec_t vec);
    logic [CLASS_W-1:0] result;
    result = '0;
    for (int unsigned i = 0; i < NUM_CLASSES; i++) begin
      if (vec[i]) begin
        result = CLASS_W'(i);
      end
    end
    return result;
  endfunction

  // Queue state of this half, by local index
  logic [PKTS_W-1:0] packets[HALF_QUEUES];
  logic [HALF_QUEUES-1:0] pause_q;
  logic [HALF_QUEUES-1:0] has_packet;
  logic [HALF_QUEUES-1:0] one_packet;
  logic [HALF_QUEUES-1:0] strict_q;
  logic [HALF_QUEUES-1:0] open_q;
  logic [HALF_QUEUES-1:0] dwrr_eligible;
  logic [HALF_QUEUES-1:0] credit;
  logic [HALF_QUEUES-1:0] guar_ok;
  logic [HALF_QUEUES-1:0] queue_open;
  logic [HALF_PORTS-1:0] port_open;

  logic [LANES-1:0] app_valid;
  queue_t [LANES-1:0] app_queue;

  // Settings of this half's queues and ports
  logic [WEIGHT_W-1:0] dwrr_weight[HALF_QUEUES];
  logic [GUAR_W-1:0] guar_bytes[HALF_QUEUES];
  logic [PERIOD_W-1:0] guar_period[HALF_PORTS];
  rate_t q_rate[HALF_QUEUES];
  burst_t q_burst[HALF_QUEUES];
  rate_t p_rate[HALF_PORTS];
  burst_t p_burst[HALF_PORTS];

  // Settings loaded after reset and after every commit
  logic load;

  // Per-port pointers and maintenance spacing
  logic [CLASS_W-1:0] dwrr_next[HALF_PORTS];
  logic [CLASS_W-1:0] guar_next[HALF_PORTS];
  logic [CLASS_W-1:0] maint_next[HALF_PORTS];
  logic [CLASS_W-1:0] since_maint[HALF_PORTS];

  // Returned lengths, one-hot by queue and port, by tier
  logic [HALF_QUEUES-1:0] charge_dwrr;
  logic [HALF_QUEUES-1:0] charge_guar;
  logic [HALF_QUEUES-1:0] charge_queue;
  logic [HALF_PORTS-1:0] charge_port;
  logic [LEN_W-1:0] charge_len;

  // Stage 1
  port_t s1_port;
  port_index_t s1_index;
  class_vec_t s1_maint_vec;
  class_vec_t s1_drain_vec;
  class_vec_t s1_strict_vec;
  class_vec_t s1_guar_vec;
  class_vec_t s1_dwrr_vec;
  class_vec_t s1_open;
  logic s1_maint_due;
  logic s1_age_blocked;
  logic s1_limit_ok;
  logic [1:0] s1_in_flight;
  logic [ROOM_W-1:0] s1_room;
  logic s1_recheck_done;
  logic s1_recheck_charge;

  // Stage 2
  logic s2_valid;
  // Local index of the slot's port
  port_index_t s2_port;
  class_vec_t s2_maint_vec;
  class_vec_t s2_drain_vec;
  class_vec_t s2_strict_vec;
  class_vec_t s2_guar_vec;
  class_vec_t s2_dwrr_vec;
  logic s2_strict_any;
  logic s2_guar_any;
  logic s2_maint_due;
  logic s2_pick_ok;
  logic s2_recheck_done;
  logic s2_recheck_charge;
  logic [LEN_W-1:0] s2_len_max;
  logic [LEN_W-1:0] s2_recheck_len;
  logic s2_len_ok;
  logic s2_take_maint;
  logic s2_take_pick;
  tier_e s2_tier;
  logic [CLASS_W-1:0] s2_class;

  // Stage 3 (pop) and the cycle of its answer
  logic s3_valid;
  queue_t s3_queue;
  tier_e s3_tier;
  logic s4_valid;
  queue_t s4_queue;
  tier_e s4_tier;

  // Received pause, registered at the input
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pause_q <= '0;
    end else begin
      for (int unsigned i = 0; i < HALF_QUEUES; i++) begin
        pause_q[i] <= rx_pause[half_queue(HALF, i)];
      end
    end
  end

  // Settings of this half
  always_comb begin
    for (int unsigned i = 0; i < HALF_QUEUES; i++) begin
      dwrr_weight[i] = cfg.dwrr_weight[half_queue(HALF, i)];
      guar_bytes[i]  = sched_cfg.guar_bytes[half_queue(HALF, i)];
      q_rate[i]      = sched_cfg.q_rate[half_queue(HALF, i)];
      q_burst[i]     = sched_cfg.q_burst[half_queue(HALF, i)];
    end
    for (int unsigned i = 0; i < HALF_PORTS; i++) begin
      guar_period[i] = sched_cfg.guar_period[half_port(HALF, i)];
      p_rate[i]      = sched_cfg.p_rate[half_port(HALF, i)];
      p_burst[i]     = sched_cfg.p_burst[half_port(HALF, i)];
    end
  end

  // Reset and commit load the buckets and restart the periods one cycle later, when
  // the live set is the new one whichever edge the pulse was raised on.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load <= 1'b1;
    end else begin
      load <= sched_cfg.commit;
    end
  end

  // Eligible in any tier but aging: backlogged, not paused, not draining, port up, shapers
  // not negative. Strict queues stay out of DWRR.
  always_comb begin
    for (int unsigned i = 0; i < HALF_QUEUES; i++) begin
      port_t queue_port;
      queue_port = half_port(HALF, i / NUM_CLASSES);
      strict_q[i] = sched_cfg.strict[queue_port][i%NUM_CLASSES];
      open_q[i] = has_packet[i] && !pause_q[i] && !egress.drain[half_queue(HALF, i)] &&
          port.up[queue_port] && queue_open[i] && port_open[i/NUM_CLASSES];
      dwrr_eligible[i] = open_q[i] && !strict_q[i];
    end
  end

  // Appends of the cycle, one per enqueue lane
  assign app_valid = queue.app_valid;
  assign app_queue = queue.app_queue;

  // Packets not yet popped, per queue, with registered zero and one flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < HALF_QUEUES; i++) begin
        packets[i] <= '0;
      end
      has_packet <= '0;
      one_packet <= '0;
    end else begin
      for (int unsigned i = 0; i < HALF_QUEUES; i++) begin
        logic [PKTS_W-1:0] next_packets;
        next_packets = packets[i] - PKTS_W'(s3_valid && s3_queue == half_queue(HALF, i));
        for (int unsigned l = 0; l < LANES; l++) begin
          next_packets = next_packets + PKTS_W'(app_valid[l] && app_queue[l] == half_queue(HALF, i));
        end
        packets[i] <= next_packets;
        has_packet[i] <= next_packets != '0;
        one_packet[i] <= next_packets == PKTS_W'(1'b1);
      end
    end
  end

  // Returned lengths, charged one cycle later by the tier of the pick
  // The queue is registered one-hot to keep its decode off the charge sums.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      charge_dwrr  <= '0;
      charge_guar  <= '0;
      charge_queue <= '0;
      charge_port  <= '0;
      charge_len   <= '0;
    end else begin
      charge_dwrr  <= '0;
      charge_guar  <= '0;
      charge_queue <= '0;
      charge_port  <= '0;
      if (queue.done_valid && !maint_tier(queue.done_tier)) begin
        charge_queue[queue_in_half(queue.done_queue)] <= 1'b1;
        charge_port[port_in_half(port_of_queue(queue.done_queue))] <= 1'b1;
        charge_dwrr[queue_in_half(queue.done_queue)] <= queue.done_tier == TIER_DWRR;
        charge_guar[queue_in_half(queue.done_queue)] <= queue.done_tier == TIER_GUAR;
      end
      charge_len <= queue.done_desc.len;
    end
  end

  ltm_sched_dwrr #(
      .PORTS(HALF_PORTS)
  ) u_dwrr (
      .clk       (clk),
      .rst_n     (rst_n),
      .eligible  (dwrr_eligible),
      .empty     (~has_packet),
      .weight    (dwrr_weight),
      .quantum   (cfg.dwrr_quantum),
      .charge_hit(charge_dwrr),
      .charge_len(charge_len),
      .credit    (credit)
  );

  ltm_sched_guar #(
      .PORTS(HALF_PORTS)
  ) u_guar (
      .clk        (clk),
      .rst_n      (rst_n),
      .load       (load),
      .guar_bytes (guar_bytes),
      .guar_period(guar_period),
      .charge_hit (charge_guar),
      .charge_len (charge_len),
      .guar_ok    (guar_ok)
  );

  ltm_sched_shaper #(
      .COUNT(HALF_QUEUES)
  ) u_queue_shaper (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (load),
      .rate      (q_rate),
      .burst     (q_burst),
      .charge_hit(charge_queue),
      .charge_len(charge_len),
      .open      (queue_open)
  );

  ltm_sched_shaper #(
      .COUNT(HALF_PORTS)
  ) u_port_shaper (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (load),
      .rate      (p_rate),
      .burst     (p_burst),
      .charge_hit(charge_port),
      .charge_len(charge_len),
      .open      (port_open)
  );

  // Stage 1: candidates of the slot's queues per tier
  // The pop in stage 3 has not reached the packet count yet, so it is taken off here.
  always_comb begin
    class_vec_t avail;
    class_vec_t due;
    class_vec_t regular;
    class_vec_t with_credit;
    logic pick_in_s2;
    logic pick_in_s3;
    logic pick_in_s4;
    logic [LIMIT_W-1:0] s1_commit;

    s1_port = slot.slot_port;
    s1_index = HALF_PORT_W'(port_in_half(s1_port));

    // An aged head is only taken while no pop of its queue is in the pipeline, because
    // the due bit of a queue whose pick is in flight refers to a head that has left. A
    // stage 2 pick is never of this port, so a pick there blocks aging only by its port.
    s1_age_blocked = s2_valid && s2_port == s1_index;

    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      queue_t q;
      logic [INDEX_W-1:0] i;
      logic popping;
      q = {s1_port, CLASS_W'(c)};
      i = INDEX_W'(queue_in_half(q));
      popping = (s3_valid && s3_queue == q) || (s4_valid && s4_queue == q);
      avail[c] = has_packet[i] && !(s3_valid && s3_queue == q && one_packet[i]);
      s1_drain_vec[c] = avail[c] && egress.drain[q];
      due[c] = avail[c] && age.due[q] && !popping && !s1_age_blocked && egress.maint_room;
      s1_open[c] = avail[c] && open_q[i];
      regular[c] = s1_open[c] && !strict_q[i];
      s1_strict_vec[c] = s1_open[c] && strict_q[i];
      s1_guar_vec[c] = regular[c] && guar_ok[i];
      with_credit[c] = regular[c] && credit[i];
    end
    s1_maint_vec = s1_drain_vec | due;

    // Queues with credit first. When none has credit left we still pick an eligible
    // queue, so the slot is not lost while the next sub-round's quanta land, and its
    // length is charged as usual.
    s1_dwrr_vec = (with_credit != '0) ? with_credit : regular;

    s1_maint_due = !port.up[s1_port] || since_maint[s1_index] == MAINT_GAP;

    // Picks of this port not yet counted in its committed cells
    pick_in_s2 = s2_valid && s2_port == s1_index && s2_pick_ok;
    pick_in_s3 = s3_valid && !maint_tier(s3_tier) && port_of_queue(s3_queue) == s1_port;
    pick_in_s4 = s4_valid && !maint_tier(s4_tier) && port_of_queue(s4_queue) == s1_port;
    s1_in_flight = 2'(pick_in_s2) + 2'(pick_in_s3) + 2'(pick_in_s4);
    s1_commit = LIMIT_W'(egress.committed[s1_port]) + LIMIT_W'(s1_in_flight);
    s1_limit_ok = s1_commit < pick_limit(cfg.mode);
    s1_room = ROOM_W'(pick_limit(cfg.mode) - s1_commit);

    // Picks in flight count one cell each here. For a pick of this port in stage 3 or 4,
    // stage 2 checks again with its length, which is then on the done bus or was there
    // one cycle before (charge_len). A pick in stage 2 is never of this port, because the
    // calendar never gives a port two slots in a row.
    s1_recheck_done = pick_in_s3;
    s1_recheck_charge = pick_in_s4;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid          <= 1'b0;
      s2_port           <= '0;
      s2_maint_vec      <= '0;
      s2_drain_vec      <= '0;
      s2_strict_vec     <= '0;
      s2_guar_vec       <= '0;
      s2_dwrr_vec       <= '0;
      s2_strict_any     <= 1'b0;
      s2_guar_any       <= 1'b0;
      s2_maint_due      <= 1'b0;
      s2_pick_ok        <= 1'b0;
      s2_recheck_done   <= 1'b0;
      s2_recheck_charge <= 1'b0;
      s2_len_max        <= '0;
    end else begin
      s2_valid          <= slot.slot_valid;
      s2_port           <= s1_index;
      s2_maint_vec      <= s1_maint_vec;
      s2_drain_vec      <= s1_drain_vec;
      s2_strict_vec     <= s1_strict_vec;
      s2_guar_vec       <= s1_guar_vec;
      s2_dwrr_vec       <= s1_dwrr_vec;
      s2_strict_any     <= s1_strict_vec != '0;
      s2_guar_any       <= s1_guar_vec != '0;
      s2_maint_due      <= s1_maint_due;
      s2_pick_ok        <= slot.slot_valid && s1_limit_ok && s1_open != '0;
      s2_recheck_done   <= s1_recheck_done;
      s2_recheck_charge <= s1_recheck_charge;
      s2_len_max        <= LEN_W'(s1_room) << CELL_SHIFT;
    end
  end

  // Stage 2: commit limit with the cells of the pick in flight
  // That pick was counted as one cell, so the limit holds if its frame has no more cells
  // than the room left in stage 1. We compare its length with the room in bytes, which
  // keeps the cell rounding off the done path.
  always_comb begin
    s2_recheck_len = s2_recheck_done ? queue.done_desc.len : charge_len;
    s2_len_ok = !(s2_recheck_done || s2_recheck_charge) || s2_recheck_len <= s2_len_max;
  end

  // Stage 2: tier select, then the queue within the tier
  // The four selections run side by side and the tier flags only steer the last mux.
  always_comb begin
    logic [CLASS_W-1:0] maint_class;
    logic [CLASS_W-1:0] strict_class;
    logic [CLASS_W-1:0] guar_class;
    logic [CLASS_W-1:0] dwrr_class;

    maint_class   = round_robin(s2_maint_vec, maint_next[s2_port]);
    strict_class  = highest(s2_strict_vec);
    guar_class    = round_robin(s2_guar_vec, guar_next[s2_port]);
    dwrr_class    = round_robin(s2_dwrr_vec, dwrr_next[s2_port]);

    s2_take_maint = s2_valid && s2_maint_due && s2_maint_vec != '0;
    s2_take_pick  = s2_valid && !s2_take_maint && s2_pick_ok && s2_len_ok;
    if (s2_take_maint) begin
      s2_class = maint_class;
      s2_tier  = s2_drain_vec[maint_class] ? TIER_MAINT : TIER_AGE;
    end else if (s2_strict_any) begin
      s2_class = strict_class;
      s2_tier  = TIER_STRICT;
    end else if (s2_guar_any) begin
      s2_class = guar_class;
      s2_tier  = TIER_GUAR;
    end else begin
      s2_class = dwrr_class;
      s2_tier  = TIER_DWRR;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < HALF_PORTS; i++) begin
        dwrr_next[i]   <= '0;
        guar_next[i]   <= '0;
        maint_next[i]  <= '0;
        since_maint[i] <= MAINT_GAP;
      end
    end else if (s2_valid) begin
      if (s2_take_pick && s2_tier == TIER_DWRR) begin
        dwrr_next[s2_port] <= s2_class + 1'b1;
      end
      if (s2_take_pick && s2_tier == TIER_GUAR) begin
        guar_next[s2_port] <= s2_class + 1'b1;
      end
      if (s2_take_maint) begin
        maint_next[s2_port]  <= s2_class + 1'b1;
        since_maint[s2_port] <= '0;
      end else if (since_maint[s2_port] != MAINT_GAP) begin
        since_maint[s2_port] <= since_maint[s2_port] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
      s3_queue <= '0;
      s3_tier  <= TIER_DWRR;
      s4_valid <= 1'b0;
      s4_queue <= '0;
      s4_tier  <= TIER_DWRR;
    end else begin
      s3_valid <= s2_take_maint || s2_take_pick;
      s3_queue <= {half_port(HALF, 32'(s2_port)), s2_class};
      s3_tier  <= s2_tier;
      s4_valid <= s3_valid;
      s4_queue <= s3_queue;
      s4_tier  <= s3_tier;
    end
  end

  // Stage 3: pop request
  assign queue.pop_valid = s3_valid;
  assign queue.pop_queue = s3_queue;
  assign queue.pop_tier  = s3_tier;

  // In flight from the pop until the cycle of its answer, and busy ports
  always_comb begin
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      egress.inflight[q] = (s3_valid && s3_queue == queue_t'(q))
                           || (s4_valid && s4_queue == queue_t'(q));
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      logic busy_s2;
      logic busy_s3;
      logic busy_s4;
      busy_s2 = s2_valid && half_port(HALF, 32'(s2_port)) == port_t'(p) && (s2_pick_ok || s2_take_maint);
      busy_s3 = s3_valid && port_of_queue(s3_queue) == port_t'(p);
      busy_s4 = s4_valid && port_of_queue(s4_queue) == port_t'(p);
      port.sched_idle[p] = !(busy_s2 || busy_s3 || busy_s4);
    end
  end

endmodule
