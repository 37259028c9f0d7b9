// Egress scheduler (placeholder: ports only)
module ltm_scheduler
  import ltm_pkg::*;
(
    input logic                                           clk,
    input logic                                           rst_n,
    input logic               [NUM_PORTS*NUM_CLASSES-1:0] rx_pause,
          ltm_slot_if.sched                               slot,
          ltm_queue_if.sched                              queue,
          ltm_egress_if.sched                             egress,
          ltm_port_if.sched                               port,
          ltm_cfg_if.sched                                cfg
);
  assign queue.pop_valid = 1'b0;
  assign queue.pop_queue = '0;
  assign queue.pop_tier  = TIER_STRICT;
  assign egress.inflight = '0;
  assign port.sched_idle = '1;
endmodule
