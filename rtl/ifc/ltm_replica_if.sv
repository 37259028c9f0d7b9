// Replica ids between admission, the multicast replicator and the dequeue engine
interface ltm_replica_if;
  import ltm_pkg::*;

  localparam int unsigned REPLICA_COUNT_W = $clog2(NUM_PORTS + 1);

  // Free ids not reserved, saturating at NUM_PORTS
  logic     [REPLICA_COUNT_W-1:0] available;

  // Admission reserves R ids (2 to 8) in the cycle it admits a multicast packet,
  // and only while R is at most available. The count is registered and takes in
  // a reserve or cancel of cycle t from t + 1, so a decision needs no forwarding
  // of the one before it. The side FIFO holds NUM_REPLICAS / 2 packets, which
  // the ids cannot outgrow, so it needs no reservation.
  logic     [          LANES-1:0] reserve_valid;
  logic     [          LANES-1:0][REPLICA_COUNT_W-1:0] reserve_count;

  // A packet that fails after its decision is never appended, so admission
  // hands back its R ids in one cancel, in any later cycle. A
  // reserve and a cancel may come in the same cycle.
  logic     [          LANES-1:0] cancel_valid;
  logic     [          LANES-1:0][REPLICA_COUNT_W-1:0] cancel_count;

  // Id of a replica node popped by a pick or by maintenance
  logic                           return_valid;
  replica_t                       return_id;

  modport repl(
      output available,
      input reserve_valid,
      input reserve_count,
      input cancel_valid,
      input cancel_count,
      input return_valid,
      input return_id
  );

  modport adm(
      input available,
      output reserve_valid,
      output reserve_count,
      output cancel_valid,
      output cancel_count
  );

  modport deq(output return_valid, output return_id);
endinterface
