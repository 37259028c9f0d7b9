// Cell-link read port of the queue link manager, used by the walkers
interface ltm_cell_link_if;
  import ltm_pkg::*;

  logic  rd_valid;
  cell_t rd_cell;
  // Lane whose cell link RAM holds rd_cell
  lane_t rd_lane;
  // Successor of rd_cell, one cycle after rd_valid
  cell_t rd_next;

  modport qlink(input rd_valid, input rd_cell, input rd_lane, output rd_next);

  modport walker(output rd_valid, output rd_cell, output rd_lane, input rd_next);
endinterface
