// Head-of-queue aging. A tick counter advances the timestamp once every AGE_TICK
// cycles. Two judges compare a queue's head stamp with the class limit: one visits
// every queue in turn, one per cycle, and one looks again at a queue right after its
// pop returns, so a run of aged packets leaves at the scheduler's pace. A queue found
// aged stays due until any pop of it is requested.
module ltm_aging
  import ltm_pkg::*;
#(
    parameter int unsigned HALF = 0
) (
    input logic                  clk,
    input logic                  rst_n,
          ltm_age_if.aging       age,
          ltm_sched_cfg_if.aging sched_cfg,
          ltm_queue_if.aging     queue,
          ltm_egress_if.aging    egress,
          ltm_cfg_if.aging       cfg
);

  localparam int unsigned NUM_JUDGES = 2;
  localparam int unsigned SCAN = 0;
  localparam int unsigned FOLLOW = 1;
  localparam int unsigned INDEX_W = $clog2(HALF_QUEUES);

  localparam logic [HALVES-1:0] HALF_BIT = 1 << HALF;

  typedef logic [INDEX_W-1:0] index_t;

  typedef logic [TS_W-1:0] stamp_t;
  typedef logic [AGE_LIMIT_W-1:0] limit_t;

  // Timestamp
  logic   [ AGE_TICK_W-1:0] tick_count;
  logic                     tick;
  stamp_t                   now;

  // Queues to judge, and pops of this half's queues by local index
  index_t                   scan_index;
  logic                     follow_valid;
  queue_t                   follow_queue;
  logic   [HALF_QUEUES-1:0] pop_hit;

  // Judge stage 0: read the head
  logic   [ NUM_JUDGES-1:0] read_valid;
  queue_t                   read_queue   [NUM_JUDGES];
  limit_t                   read_limit   [NUM_JUDGES];
  logic   [ NUM_JUDGES-1:0] read_ok;

  // Judge stage 1: compare its age
  logic   [ NUM_JUDGES-1:0] judge_valid;
  queue_t                   judge_queue  [NUM_JUDGES];
  stamp_t                   judge_ts     [NUM_JUDGES];
  limit_t                   judge_limit  [NUM_JUDGES];
  stamp_t                   judge_age    [NUM_JUDGES];
  logic   [ NUM_JUDGES-1:0] judge_aged;

  // Aged queues by local index
  logic   [HALF_QUEUES-1:0] aged_set;
  logic   [HALF_QUEUES-1:0] aged;
  logic   [HALF_QUEUES-1:0] inflight;

  // Timestamp, restarted with the live set
  assign tick = tick_count >= sched_cfg.age_tick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_count <= AGE_TICK_W'(1);
    end else if (sched_cfg.commit || tick) begin
      tick_count <= AGE_TICK_W'(1);
    end else begin
      tick_count <= tick_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
    end else if (tick) begin
      now <= now + stamp_t'(1);
    end
  end

  assign age.now = now;

  // Pops requested this cycle
  for (genvar q = 0; q < HALF_QUEUES; q++) begin : g_pop
    assign pop_hit[q]  = queue.pop_valid && (queue.pop_queue == half_queue(HALF, q));
    assign inflight[q] = egress.inflight[half_queue(HALF, q)];
  end

  // Queues to judge: the scan, and the queue whose pop returned last cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_index   <= '0;
      follow_valid <= 1'b0;
    end else begin
      scan_index   <= scan_index + index_t'(1);
      follow_valid <= queue.done_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (queue.done_valid) begin
      follow_queue <= queue.done_queue;
    end
  end

  assign read_valid[SCAN]   = 1'b1;
  assign read_queue[SCAN]   = half_queue(HALF, 32'(scan_index));
  assign read_valid[FOLLOW] = follow_valid;
  assign read_queue[FOLLOW] = follow_queue;

  // A head is judged only while the queue table holds it and no pop of the queue is
  // requested or in flight, and the verdict is dropped if a pop or a commit comes
  // before it lands. So a due queue always names the head that was judged.
  for (genvar j = 0; j < NUM_JUDGES; j++) begin : g_judge
    assign read_limit[j] = sched_cfg.age_limit[read_queue[j][CLASS_W-1:0]];
    assign read_ok[j] = read_valid[j] && age.head_ok[read_queue[j]] && !queue.empty[read_queue[j]]
        && !egress.inflight[read_queue[j]] && !pop_hit[queue_in_half(
        read_queue[j]
    )] && !sched_cfg.commit && (read_limit[j] != '0);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        judge_valid[j] <= 1'b0;
      end else begin
        judge_valid[j] <= read_ok[j];
      end
    end

    always_ff @(posedge clk) begin
      if (read_ok[j]) begin
        judge_queue[j] <= read_queue[j];
        judge_ts[j]    <= age.head_ts[read_queue[j]];
        judge_limit[j] <= read_limit[j];
      end
    end

    // The age is taken modulo 2^16. The limit is at most 32,767 ticks and every queue
    // is judged at least once per tick (the half's 64 or 32 queues in as many cycles,
    // AGE_TICK 64 or more), so
    // a head is found aged within a tick of crossing its limit, long before its age wraps.
    assign judge_age[j] = now - judge_ts[j];
    assign judge_aged[j] = judge_valid[j] && (judge_age[j] > stamp_t'(judge_limit[j]))
        && !pop_hit[queue_in_half(
        judge_queue[j]
    )] && !egress.inflight[judge_queue[j]] && !sched_cfg.commit;
  end

  // Aged queues, cleared by any pop request and by a commit
  always_comb begin
    aged_set = '0;
    for (int unsigned j = 0; j < NUM_JUDGES; j++) begin
      if (judge_aged[j]) begin
        aged_set[queue_in_half(judge_queue[j])] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aged <= '0;
    end else if (sched_cfg.commit) begin
      aged <= '0;
    end else begin
      aged <= (aged & ~pop_hit) | aged_set;
    end
  end

  // A pop requested this cycle or answered now, or a commit, hides the queue at once,
  // because the register clears only at the end of the cycle.
  // The other half's queues are never due.
  always_comb begin
    age.due = '0;
    for (int unsigned q = 0; q < HALF_QUEUES; q++) begin
      age.due[half_queue(HALF, q)] = !sched_cfg.commit && aged[q] && !pop_hit[q] &&
          !inflight[q];
    end
  end

  // Removed aged packets, on this half's bit of the event
  assign cfg.age_event = (queue.done_valid && (queue.done_tier == TIER_AGE)) ? HALF_BIT : '0;

endmodule
