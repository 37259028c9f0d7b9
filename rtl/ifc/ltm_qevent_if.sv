// Per-queue packet events toward the counters, and packets removed from queues
interface ltm_qevent_if;
  import ltm_pkg::*;

  // Decision of one packet, one cycle after its decision. Ports of the class that took
  // the packet and ports that dropped it, with the drop's cause.
  logic                         dec_valid;
  logic        [   CLASS_W-1:0] dec_class;
  logic        [ NUM_PORTS-1:0] dec_kept;
  logic        [ NUM_PORTS-1:0] dec_dropped;
  drop_cause_e                  dec_cause;
  logic        [     LEN_W-1:0] dec_len;
  logic                         dec_ce;

  // Admitted packet that failed before its append, counted as dropped (other) on its queues
  logic                         fail_valid;
  logic        [   CLASS_W-1:0] fail_class;
  logic        [ NUM_PORTS-1:0] fail_ports;
  logic        [     LEN_W-1:0] fail_len;

  modport adm(
      output dec_valid,
      output dec_class,
      output dec_kept,
      output dec_dropped,
      output dec_cause,
      output dec_len,
      output dec_ce,
      output fail_valid,
      output fail_class,
      output fail_ports,
      output fail_len
  );

  modport csr(
      input dec_valid,
      input dec_class,
      input dec_kept,
      input dec_dropped,
      input dec_cause,
      input dec_len,
      input dec_ce,
      input fail_valid,
      input fail_class,
      input fail_ports,
      input fail_len
  );
endinterface
