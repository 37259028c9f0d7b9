// Calendar slot and credit state toward the scheduler and the dequeue engine
interface ltm_slot_if;
  import ltm_pkg::*;

  // Port owning this cycle
  logic                  slot_valid;
  port_t                 slot_port;
  // Port has at least one credit left
  logic  [NUM_PORTS-1:0] credit_ok;

  // Cell emitted toward a port, consumes one credit
  logic                  emit_valid;
  port_t                 emit_port;

  modport cal(
      output slot_valid,
      output slot_port,
      output credit_ok,
      input emit_valid,
      input emit_port
  );

  modport sched(input slot_valid, input slot_port, input credit_ok);

  modport deq(
      input slot_valid,
      input slot_port,
      input credit_ok,
      output emit_valid,
      output emit_port
  );
endinterface
