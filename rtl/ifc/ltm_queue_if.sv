// Pop requests into the queue link manager and queue events out of it
interface ltm_queue_if;
  import ltm_pkg::*;

  // Pop request, the queue must hold a packet not yet popped
  logic                    pop_valid;
  queue_t                  pop_queue;
  tier_e                   pop_tier;

  // Popped packet, exactly one cycle after its request
  logic                    done_valid;
  queue_t                  done_queue;
  node_t                   done_node;
  desc_t                   done_desc;
  tier_e                   done_tier;
  // Lane of the sub-queue the packet came from
  lane_t                   done_lane;

  // Appends accepted into the queue table, one per lane
  logic   [     LANES-1:0] app_valid;
  queue_t [     LANES-1:0] app_queue;

  // Queue holds no packet
  logic   [NUM_QUEUES-1:0] empty;

  modport qlink(
      input pop_valid,
      input pop_queue,
      input pop_tier,
      output done_valid,
      output done_queue,
      output done_node,
      output done_desc,
      output done_tier,
      output done_lane,
      output app_valid,
      output app_queue,
      output empty
  );

  modport sched(
      output pop_valid,
      output pop_queue,
      output pop_tier,
      input done_valid,
      input done_queue,
      input done_node,
      input done_desc,
      input done_tier,
      input done_lane,
      input app_valid,
      input app_queue,
      input empty
  );

  modport deq(
      input done_valid,
      input done_queue,
      input done_node,
      input done_desc,
      input done_tier,
      input done_lane,
      input empty
  );

  modport aging(
      input pop_valid,
      input pop_queue,
      input done_valid,
      input done_queue,
      input done_tier,
      input empty
  );

  modport mon(
      input pop_valid,
      input pop_queue,
      input pop_tier,
      input done_valid,
      input done_queue,
      input done_desc,
      input done_tier,
      input done_lane,
      input empty
  );

  modport adm(
      input done_valid,
      input done_queue,
      input done_node,
      input done_desc,
      input done_tier,
      input done_lane
  );
endinterface
