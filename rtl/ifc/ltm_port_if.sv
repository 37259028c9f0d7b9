// Port state from the calendar and per-port idle reports for the drained status
interface ltm_port_if;
  import ltm_pkg::*;

  // Port enabled and inside the breakout mode
  logic [NUM_PORTS-1:0] up;

  // Idle reports, each one cycle late at most
  logic [NUM_PORTS-1:0] adm_idle;
  logic [NUM_PORTS-1:0] queues_empty;
  logic [NUM_PORTS-1:0] sched_idle;
  logic [NUM_PORTS-1:0] deq_idle;
  logic [NUM_PORTS-1:0] repl_idle;

  modport cal(
      output up,
      input adm_idle,
      input queues_empty,
      input sched_idle,
      input deq_idle,
      input repl_idle
  );

  modport adm(input up, output adm_idle);

  modport qlink(output queues_empty);

  modport sched(input up, output sched_idle);

  modport deq(input up, output deq_idle);

  modport repl(output repl_idle);
endinterface
