// Beat types of the admission pipeline
package ltm_adm_pkg;

  import ltm_pkg::*;

  typedef logic [PKT_CELLS_W-1:0] cells_t;

  // Cells of up to one packet per port, and the egress pool use, which lossless multicast
  // can take past NUM_CELLS
  typedef logic [PKT_CELLS_W+3:0] pool_cells_t;
  typedef logic [OCC_W+2:0] use_t;

  // Cells leaving one count in a cycle
  typedef logic [PKT_CELLS_W:0] leave_t;

  typedef struct packed {
    cell_t                ptr;
    logic                 sop;
    logic                 eop;
    logic [LEN_W-1:0]     len;
    port_t                src_port;
    logic [PRI_W-1:0]     pri;
    logic [CLASS_W-1:0]   tc;
    logic [NUM_PORTS-1:0] port_mask;
    logic                 ect;
    logic                 discard;
  } raw_beat_t;

  // ECN ramp of the queue of the packet's class on one port
  typedef struct packed {
    occ_t  kmin;
    occ_t  kmax;
    prob_t pmax;
    prob_t slope;
    logic  enable;
    logic  drop;
  } ecn_setting_t;

  // Settings of one packet, read once from the live set
  typedef struct packed {
    occ_t                         q_min;
    alpha_t                       q_alpha;
    alpha_t                       g_alpha;
    occ_t                         g_headroom;
    logic                         lossless;
    occ_t                         egress_pool;
    occ_t                         ingress_pool;
    ecn_setting_t [NUM_PORTS-1:0] ecn;
    ids_t                         id_limit;
    ids_t                         id_headroom;
    ids_t                         id_pool;
  } setting_t;

  // ECN ramp position of a queue's cell count
  typedef struct packed {
    logic below;
    logic above;
    occ_t excess;
  } ramp_t;

  typedef ramp_t [NUM_PORTS-1:0] ramps_t;

  // Marking probability in 1/65536, 65536 for always
  typedef logic [PROB_W:0] chance_t;
  typedef chance_t [NUM_PORTS-1:0] chances_t;

  typedef struct packed {
    cell_t                  ptr;
    logic                   sop;
    logic                   eop;
    queue_t                 dest;
    logic [NUM_PORTS-1:0]   ports;
    logic [NUM_PORTS-1:0]   down;
    logic                   mcast;
    logic [NUM_CLASSES-1:0] class_sel;
    alpha_t [NUM_PORTS-1:0] mc_alpha;
    port_t                  src_port;
    logic [PRI_W-1:0]       pri;
    logic [LEN_W-1:0]       len;
    cells_t                 cells;
    pool_cells_t [NUM_PORTS-1:0] replica_cells;
    logic [NUM_QUEUES-1:0]  dest_sel;
    logic [NUM_GROUPS-1:0]  group_sel;
    logic                   ect;
    logic [ADM_EV_W-1:0]    drop_event;
    setting_t               setting;
  } parsed_beat_t;

  // Outcome of the threshold check for one case of the lane before
  typedef struct packed {
    logic   fits;
    cells_t resv;
    cells_t over;
    logic   headroom;
    logic   group_fits;
    occ_t   seen_g_shared;
    occ_t   seen_g_headroom;
    occ_t   seen_ingress_use;
  } outcome_t;

  // A first beat after the threshold checks. Outcome index 1 holds the case of the packet of
  // the lane before admitted into this beat's queue.
  typedef struct packed {
    parsed_beat_t         beat;
    chances_t             chances;
    outcome_t [1:0]       outcome;
    logic                 same_queue;
    logic                 before_admitted;
    logic [NUM_PORTS-1:0] queue_ok;
    logic [NUM_PORTS-1:0] replica_fits;
    logic [NUM_PORTS-1:0] storm;
    logic [NUM_PORTS-1:0] ecn_mark;
    logic [NUM_PORTS-1:0] ecn_drop;
  } checked_beat_t;

  // Below KMIN wins over at or above KMAX, so a KMAX under KMIN makes a step at KMIN
  function automatic ramp_t ramp_of(input occ_t count, input occ_t kmin, input occ_t kmax);
    ramp_of.below  = count < kmin;
    ramp_of.above  = count >= kmax;
    ramp_of.excess = count - kmin;
  endfunction

  // min((o - kmin) x slope, pmax) on the ramp, 0 below it and always at or above its end
  function automatic chance_t chance_of(input ramp_t ramp, input prob_t slope, input prob_t pmax);
    logic [OCC_W+PROB_W-1:0] product;
    product = (OCC_W + PROB_W)'(ramp.excess) * (OCC_W + PROB_W)'(slope);
    if (ramp.below) return '0;
    if (ramp.above) return chance_t'(1) << PROB_W;
    return (product < (OCC_W + PROB_W)'(pmax)) ? chance_t'(product) : chance_t'(pmax);
  endfunction

  function automatic ramps_t ramps_of(input occ_t [NUM_PORTS-1:0] counts,
                                      input ecn_setting_t [NUM_PORTS-1:0] ecn);
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      ramps_of[p] = ramp_of(counts[p], ecn[p].kmin, ecn[p].kmax);
    end
  endfunction

  // Ports of a first beat that can still be admitted, for the idle report
  function automatic logic [NUM_PORTS-1:0] admissible_ports(input logic valid, input logic sop,
                                                            input logic [ADM_EV_W-1:0] drop_event,
                                                            input logic [NUM_PORTS-1:0] ports);
    return (valid && sop && drop_event == '0) ? ports : '0;
  endfunction

endpackage
