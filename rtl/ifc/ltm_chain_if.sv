// Partial chain of a packet that failed after its admission decision
interface ltm_chain_if;
  import ltm_pkg::*;

  logic                    valid;
  logic                    ready;
  cell_t                   head;
  // Cells in the chain, linked from head through the cell-link RAM
  logic  [PKT_CELLS_W-1:0] cells;
  tag_t                    tag;
  // Enqueue lane whose cell link RAMs hold the chain
  lane_t                   lane;

  modport src(output valid, input ready, output head, output cells, output tag, output lane);

  modport sink(input valid, output ready, input head, input cells, input tag, input lane);
endinterface
