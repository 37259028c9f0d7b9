// Per-queue packet events toward the counters
interface ltm_qevent_if;
  import ltm_pkg::*;

  // Decision of one packet, one cycle after its decision. Ports of the class that took the
  // packet, and the ports that dropped it with one mask per cause. Every port of the packet's
  // mask is in exactly one of the six masks. A packet with an empty mask sends no report.
  logic                 dec_valid;
  logic [  CLASS_W-1:0] dec_class;
  logic [NUM_PORTS-1:0] dec_kept;
  logic [NUM_PORTS-1:0] dec_threshold;
  logic [NUM_PORTS-1:0] dec_lossless;
  logic [NUM_PORTS-1:0] dec_stream;
  logic [NUM_PORTS-1:0] dec_down;
  logic [NUM_PORTS-1:0] dec_storm;
  logic [    LEN_W-1:0] dec_len;
  // Kept ports whose replica, or the unicast packet, carries an ECN mark
  logic [NUM_PORTS-1:0] dec_ce;

  // Admitted packet that failed before its append, a stream drop on each of its queues
  logic                 fail_valid;
  logic [  CLASS_W-1:0] fail_class;
  logic [NUM_PORTS-1:0] fail_ports;
  logic [    LEN_W-1:0] fail_len;

  modport adm(
      output dec_valid,
      output dec_class,
      output dec_kept,
      output dec_threshold,
      output dec_lossless,
      output dec_stream,
      output dec_down,
      output dec_storm,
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
      input dec_threshold,
      input dec_lossless,
      input dec_stream,
      input dec_down,
      input dec_storm,
      input dec_len,
      input dec_ce,
      input fail_valid,
      input fail_class,
      input fail_ports,
      input fail_len
  );
endinterface
