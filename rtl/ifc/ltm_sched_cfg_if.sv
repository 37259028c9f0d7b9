// Live scheduler, shaper and aging settings out of the register block
interface ltm_sched_cfg_if;
  import ltm_pkg::*;

  // Strict-priority classes per port
  logic   [NUM_CLASSES-1:0] strict     [ NUM_PORTS];

  // Guaranteed bytes per round period, period in cycles per port
  logic   [     GUAR_W-1:0] guar_bytes [NUM_QUEUES];
  logic   [   PERIOD_W-1:0] guar_period[ NUM_PORTS];

  // Token-bucket shapers, rate 0 leaves the queue or port unshaped
  rate_t                    q_rate     [NUM_QUEUES];
  burst_t                   q_burst    [NUM_QUEUES];
  rate_t                    p_rate     [ NUM_PORTS];
  burst_t                   p_burst    [ NUM_PORTS];

  // Aging tick in cycles and limit in ticks per class, limit 0 turns aging off
  logic   [ AGE_TICK_W-1:0] age_tick;
  logic   [AGE_LIMIT_W-1:0] age_limit  [NUM_CLASSES];

  // One-cycle pulse in the cycle the live set changes
  logic                     commit;

  modport csr(
      output strict,
      output guar_bytes,
      output guar_period,
      output q_rate,
      output q_burst,
      output p_rate,
      output p_burst,
      output age_tick,
      output age_limit,
      output commit
  );

  modport sched(
      input strict,
      input guar_bytes,
      input guar_period,
      input q_rate,
      input q_burst,
      input p_rate,
      input p_burst,
      input commit
  );

  modport aging(input age_tick, input age_limit, input commit);
endinterface
