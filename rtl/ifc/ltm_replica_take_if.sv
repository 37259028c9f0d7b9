// Replica ids from the id list to one lane's replicator
interface ltm_replica_take_if;
  import ltm_pkg::*;

  // An id is offered while avail is high, and taken in the cycle take is raised
  logic     avail;
  replica_t id;
  logic     take;

  // The replicator has a packet waiting for ids. It comes from flops, so the
  // list can share out a lone id without a path from one lane's take to the other.
  logic     need;

  modport ids(output avail, output id, input take, input need);

  modport repl(input avail, input id, output take, output need);
endinterface
