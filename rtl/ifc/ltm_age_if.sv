// Head-of-queue aging: timestamps, queue heads and aged queues
interface ltm_age_if;
  import ltm_pkg::*;

  // Timestamp in aging ticks, stamped into each descriptor at its decision
  logic [       TS_W-1:0] now;

  // Timestamp of each queue's head, valid where head_ok is set
  logic [       TS_W-1:0] head_ts[NUM_QUEUES];
  logic [ NUM_QUEUES-1:0] head_ok;

  // Head of the queue has aged and no pop of it is in flight
  logic [ NUM_QUEUES-1:0] due;

  modport aging(output now, input head_ts, input head_ok, output due);

  modport adm(input now);

  modport qlink(output head_ts, output head_ok);

  modport sched(input due);
endinterface
