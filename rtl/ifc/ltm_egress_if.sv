// Dequeue engine to scheduler: committed cells per port and queues to drain
interface ltm_egress_if;
  import ltm_pkg::*;

  localparam int unsigned COMMIT_W = 8;

  // Cells in the port's descriptor FIFO and walker, not yet emitted
  logic [  COMMIT_W-1:0] committed[NUM_PORTS];
  // Queues whose packets go to the maintenance popper
  logic [NUM_QUEUES-1:0] drain;
  // Maintenance work queue can take an aging pop
  logic                  maint_room;
  // Queue has a pick or maintenance pop in flight
  logic [NUM_QUEUES-1:0] inflight;

  modport deq(output committed, output drain, output maint_room, input inflight);

  modport sched(input committed, input drain, input maint_room, output inflight);

  modport aging(input inflight);
endinterface
