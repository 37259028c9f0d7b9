// Replica id of a popped replica node, from one dequeue half back to the id list
interface ltm_id_return_if;
  import ltm_pkg::*;

  logic     valid;
  replica_t id;

  modport deq(output valid, output id);

  modport ids(input valid, input id);
endinterface
