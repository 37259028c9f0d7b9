// Internal release channel into the cell pool
interface ltm_release_if;
  import ltm_pkg::*;

  logic  valid;
  logic  ready;
  cell_t ptr;
  tag_t  tag;
  // Cleared for cells whose ingress charge is gone or never existed
  logic  charged;
  // Raised by the sink while a counted release has waited too long, so the
  // source's unit sends no multicast cell to egress
  logic  mcast_hold;

  modport src(output valid, input ready, output ptr, output tag, output charged, input mcast_hold);

  modport sink(input valid, output ready, input ptr, input tag, input charged, output mcast_hold);
endinterface
