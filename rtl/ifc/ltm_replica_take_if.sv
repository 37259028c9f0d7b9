// Replica ids from the id list to one lane's replicator
interface ltm_replica_take_if;
  import ltm_pkg::*;

  // An id is offered while avail is high, and taken in the cycle take is raised
  logic     avail;
  replica_t id;
  logic     take;

  modport ids(output avail, output id, input take);

  modport repl(input avail, input id, output take);
endinterface
