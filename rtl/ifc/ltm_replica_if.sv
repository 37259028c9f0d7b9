// Replica ids between admission, the multicast replicator and the dequeue engine
interface ltm_replica_if;
  import ltm_pkg::*;

  localparam int unsigned REPLICA_W = $clog2(NUM_REPLICAS);
  localparam int unsigned REPLICA_COUNT_W = $clog2(NUM_PORTS + 1);

  // Ids free for admission to reserve
  logic [REPLICA_COUNT_W-1:0] available;

  // Reservation made by an admission decision, taken from the free ids
  logic                       reserve_valid;
  logic [REPLICA_COUNT_W-1:0] reserve_count;

  // Reservation of a packet that failed after its decision, handed back whole
  logic                       cancel_valid;
  logic [REPLICA_COUNT_W-1:0] cancel_count;

  // Id of a popped or flushed replica node
  logic                       return_valid;
  logic [      REPLICA_W-1:0] return_id;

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
