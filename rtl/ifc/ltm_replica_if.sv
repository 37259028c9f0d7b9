// Replica id reservations between admission and the replica id list
interface ltm_replica_if;
  import ltm_pkg::*;

  localparam int unsigned REPLICA_COUNT_W = $clog2(NUM_PORTS + 1);
  localparam int unsigned AVAILABLE_MAX = LANES * NUM_PORTS;
  localparam int unsigned AVAILABLE_W = $clog2(AVAILABLE_MAX + 1);

  // Free ids not reserved, saturating at what the packets of one cycle can take. Each
  // lane still reserves at most NUM_PORTS, so admission clamps its own view to that.
  logic [AVAILABLE_W-1:0]                      available;

  // Admission reserves R ids (2 to 8) in the cycle it admits a multicast packet,
  // and only while R is at most available. The count is registered and takes in
  // a reserve or cancel of cycle t from t + 1, so a decision needs no forwarding
  // of the one before it. Both lanes see the same count in a cycle, so lane 1 may
  // reserve only what is left after lane 0's packet of that cycle at its largest
  // charge. The side FIFO of each lane holds NUM_REPLICAS / 2 packets, which the
  // ids cannot outgrow, so it needs no reservation.
  logic [      LANES-1:0]                      reserve_valid;
  logic [      LANES-1:0][REPLICA_COUNT_W-1:0] reserve_count;

  // A packet that fails after its decision is never appended, so admission
  // hands back its R ids in one cancel, in any later cycle, on the lane that
  // reserved them. A lane may reserve and cancel in the same cycle.
  logic [      LANES-1:0]                      cancel_valid;
  logic [      LANES-1:0][REPLICA_COUNT_W-1:0] cancel_count;

  modport repl(
      output available,
      input reserve_valid,
      input reserve_count,
      input cancel_valid,
      input cancel_count
  );

  modport adm(
      input available,
      output reserve_valid,
      output reserve_count,
      output cancel_valid,
      output cancel_count
  );
endinterface
