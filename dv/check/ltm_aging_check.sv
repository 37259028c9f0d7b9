// Aging rules on the timestamp, the exported queue heads, aged queues and aging pops
module ltm_aging_check
  import ltm_pkg::*;
#(
    parameter int unsigned HALF = 0
) (
    input logic clk,
    input logic rst_n,

    // Timestamp and settings
    input logic [       TS_W-1:0] now,
    input logic [ AGE_TICK_W-1:0] age_tick,
    input logic [AGE_LIMIT_W-1:0] age_limit[NUM_CLASSES],
    input logic                   commit,

    // Queue heads and aged queues
    input logic [      TS_W-1:0] head_ts[NUM_QUEUES],
    input logic [NUM_QUEUES-1:0] head_ok,
    input logic [NUM_QUEUES-1:0] due,

    // Pops and their answers
    input logic                    pop_valid,
    input queue_t                  pop_queue,
    input logic                    done_valid,
    input queue_t                  done_queue,
    input logic   [      TS_W-1:0] done_ts,
    input tier_e                   done_tier,
    input logic   [NUM_QUEUES-1:0] empty,
    input logic   [NUM_QUEUES-1:0] inflight,

    // Removed aged packets
    input logic [HALVES-1:0] age_event
);

  typedef logic [TS_W-1:0] stamp_t;

  localparam logic [HALVES-1:0] HALF_BIT = 1 << HALF;

  // Queues of this half: those of ports HALF, HALF + HALVES and so on
  function automatic logic [NUM_QUEUES-1:0] own_queues();
    logic [NUM_QUEUES-1:0] queues;
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      queues[q] = 32'(port_of_queue(queue_t'(q))) % HALVES == HALF;
    end
    return queues;
  endfunction

  // Cycles from a commit after which no decision in flight used the old limits
  localparam int unsigned COMMIT_SETTLE = 8;
  localparam int unsigned SETTLE_W = $clog2(COMMIT_SETTLE + 1);

  // Timestamp period
  stamp_t                   now_last;
  logic   [   AGE_TICK_W:0] since_advance;
  logic                     period_clean;
  logic                     advanced_once;
  logic                     advance;

  // Heads of the cycle before and the stamp each pop must return
  stamp_t                   head_ts_last      [NUM_QUEUES];
  logic   [ NUM_QUEUES-1:0] head_ok_last;
  logic                     expect_last_valid;
  stamp_t                   expect_last_ts;
  logic                     expect_now_valid;
  stamp_t                   expect_now_ts;
  logic   [ NUM_QUEUES-1:0] pop_hit;
  logic   [ NUM_QUEUES-1:0] pop_hit_last;

  // Commits in the last few cycles
  logic   [   SETTLE_W-1:0] since_commit;
  logic                     settled;

  // Aging pops against the age of what they returned
  stamp_t                   done_age;
  logic   [AGE_LIMIT_W-1:0] done_limit;

  assign advance = now != now_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_last      <= '0;
      since_advance <= '0;
      period_clean  <= 1'b0;
      advanced_once <= 1'b0;
    end else begin
      now_last <= now;
      if (advance) begin
        since_advance <= (AGE_TICK_W + 1)'(1);
        period_clean  <= !commit;
        advanced_once <= 1'b1;
      end else begin
        if (since_advance != '1) begin
          since_advance <= since_advance + 1'b1;
        end
        if (commit) begin
          period_clean <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_commit <= '0;
    end else if (commit) begin
      since_commit <= '0;
    end else if (!settled) begin
      since_commit <= since_commit + 1'b1;
    end
  end

  assign settled = since_commit == SETTLE_W'(COMMIT_SETTLE) && !commit;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_pop
    assign pop_hit[q] = pop_valid && pop_queue == queue_t'(q);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_ok_last      <= '0;
      pop_hit_last      <= '0;
      expect_last_valid <= 1'b0;
      expect_now_valid  <= 1'b0;
    end else begin
      head_ok_last      <= head_ok;
      pop_hit_last      <= pop_hit;
      expect_last_valid <= pop_valid && head_ok_last[pop_queue];
      expect_now_valid  <= pop_valid && head_ok[pop_queue];
    end
  end

  always_ff @(posedge clk) begin
    head_ts_last <= head_ts;
    if (pop_valid) begin
      expect_last_ts <= head_ts_last[pop_queue];
      expect_now_ts  <= head_ts[pop_queue];
    end
  end

  assign done_limit = age_limit[done_queue[CLASS_W-1:0]];
  assign done_age   = now - done_ts;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Timestamp: one step at a time, AGE_TICK cycles apart between commits
  a_now_known :
  assert property (!$isunknown({now, due, head_ok, age_event}));
  a_done_known :
  assert property (done_valid |-> !$isunknown({done_queue, done_ts, done_tier}));
  a_now_step :
  assert property (1'b1 |=> now == $past(now) || now == $past(now) + stamp_t'(1));
  a_tick_period :
  assert property (advance && advanced_once && period_clean && !commit
                   |-> since_advance == (AGE_TICK_W + 1)'(age_tick));

  // Exported heads: the next pop returns the stamp shown one cycle and zero cycles before
  a_head_ts_last :
  assert property (done_valid && expect_last_valid |-> done_ts == expect_last_ts);
  a_head_ts_now :
  assert property (done_valid && expect_now_valid |-> done_ts == expect_now_ts);

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    logic [AGE_LIMIT_W-1:0] limit;
    stamp_t head_age;

    assign limit    = age_limit[q%NUM_CLASSES];
    assign head_age = now - head_ts[q];

    // A shown head stays put until its queue is popped
    a_head_stable :
    assert property (head_ok[q] && head_ok_last[q] && !pop_hit_last[q]
                     |-> head_ts[q] == head_ts_last[q]);
    a_head_not_empty :
    assert property (head_ok[q] |-> !empty[q]);

    // Aged queues: never with a pop requested or in flight, only for a shown head
    a_due_no_pop :
    assert property (due[q] |-> !inflight[q] && !pop_hit[q]);
    a_due_head :
    assert property (due[q] |-> !empty[q] && head_ok[q]);
    a_due_aged :
    assert property ($rose(due[q]) && !commit |-> limit != '0 && head_age > stamp_t'(limit));
  end

  // Verdicts under the old limits are dropped with a commit
  a_due_commit :
  assert property (commit |-> due == '0);
  a_due_own_half :
  assert property ((due & ~own_queues()) == '0);

  // Aging pops remove only aged heads (DR-3) and each one is counted once
  a_age_pop_aged :
  assert property (done_valid && done_tier == TIER_AGE && settled
                   |-> done_limit != '0 && done_age > stamp_t'(done_limit));
  a_age_event :
  assert property (age_event == ((done_valid && done_tier == TIER_AGE) ? HALF_BIT : '0));

endmodule
