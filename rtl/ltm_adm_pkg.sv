// Beat types of the admission pipeline
package ltm_adm_pkg;

  import ltm_pkg::*;

  typedef logic [PKT_CELLS_W-1:0] cells_t;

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

  // Settings of one packet, read once from the live set
  typedef struct packed {
    occ_t   q_min;
    alpha_t q_alpha;
    alpha_t g_alpha;
    occ_t   g_headroom;
    logic   lossless;
    occ_t   egress_pool;
    occ_t   ingress_pool;
    occ_t   ecn_kmin;
    occ_t   ecn_kmax;
    prob_t  ecn_pmax;
    prob_t  ecn_slope;
    logic   ecn_enable;
    logic   ecn_drop;
    ids_t   id_limit;
    ids_t   id_headroom;
    ids_t   id_pool;
  } setting_t;

  // ECN ramp position of the queue's cell count
  typedef struct packed {
    logic below;
    logic above;
    occ_t excess;
  } ramp_t;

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
    logic [NUM_QUEUES-1:0]  dest_sel;
    logic [NUM_GROUPS-1:0]  group_sel;
    logic                   ect;
    logic [ADM_EV_W-1:0]    drop_event;
    setting_t               setting;
  } parsed_beat_t;

  function automatic ramp_t ramp_of(input occ_t count, input occ_t kmin, input occ_t kmax);
    ramp_of.below  = count < kmin;
    ramp_of.above  = count >= kmax;
    ramp_of.excess = count - kmin;
  endfunction

  // Ports of a first beat that can still be admitted, for the idle report
  function automatic logic [NUM_PORTS-1:0] admissible_ports(input logic valid, input logic sop,
                                                            input logic [ADM_EV_W-1:0] drop_event,
                                                            input logic [NUM_PORTS-1:0] ports);
    return (valid && sop && drop_event == '0) ? ports : '0;
  endfunction

endpackage
