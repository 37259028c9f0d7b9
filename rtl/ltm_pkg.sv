// Shared sizes, fields and types of Ludza-TM
package ltm_pkg;

  // Buffer size, the reduced build is used for layout
`ifdef LTM_FORMAL
  // Proof size of the buffer core. The two-lane id list proof takes 16 replica ids, so
  // that the free id count reaches its saturation at LANES x NUM_PORTS.
  localparam int unsigned NUM_CELLS = 16;
`ifdef LTM_FORMAL_WIDE_IDS
  localparam int unsigned NUM_REPLICAS = 16;
`else
  localparam int unsigned NUM_REPLICAS = 8;
`endif
`elsif LTM_REDUCED
  localparam int unsigned NUM_CELLS = 2048;
  localparam int unsigned NUM_REPLICAS = 1024;
`else
  localparam int unsigned NUM_CELLS = 16384;
  localparam int unsigned NUM_REPLICAS = 8192;
`endif

  localparam int unsigned CELL_W = $clog2(NUM_CELLS);
  localparam int unsigned OCC_W = CELL_W + 1;

  // Replica ids: an id, and a count of ids from 0 to NUM_REPLICAS
  localparam int unsigned REPLICA_W = $clog2(NUM_REPLICAS);
  localparam int unsigned IDS_W = REPLICA_W + 1;

  // A packet node is a cell, or with the top bit set a replica id. Replica node i sits
  // at REPLICA_BASE + i in the packet link RAM, so the RAM has a gap below it when
  // the ids are wider than the cells.
  localparam int unsigned NODE_W = (CELL_W > REPLICA_W ? CELL_W : REPLICA_W) + 1;
  localparam int unsigned REPLICA_BASE = 2 ** (NODE_W - 1);
  localparam int unsigned NUM_NODES = REPLICA_BASE + NUM_REPLICAS;

  // Enqueue lanes and dequeue halves. The two-lane build (400G port group) takes two
  // enqueues and makes two dequeues per cycle. Ingress port p enqueues on lane p mod 2,
  // and egress port p with its queues belongs to dequeue half p mod 2.
`ifdef LTM_TWO_LANE
  localparam int unsigned LANES = 2;
`else
  localparam int unsigned LANES = 1;
`endif
  localparam int unsigned HALVES = LANES;
  localparam int unsigned LANE_W = 1;
  localparam int unsigned LANE_COUNT_W = $clog2(LANES + 1);
  // Release ports of the cell pool: an egress and an internal one per lane
  localparam int unsigned REL_PORTS = 2 * LANES;

  // Ports, classes, queues and priority groups
  localparam int unsigned NUM_PORTS = 8;
  localparam int unsigned PORT_W = 3;
  localparam int unsigned NUM_CLASSES = 8;
  localparam int unsigned CLASS_W = 3;
  localparam int unsigned NUM_PRIS = 8;
  localparam int unsigned PRI_W = 3;
  localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES;
  localparam int unsigned QUEUE_W = PORT_W + CLASS_W;
  localparam int unsigned NUM_GROUPS = NUM_PORTS * NUM_PRIS;
  localparam int unsigned GROUP_W = PORT_W + PRI_W;
  localparam int unsigned HALF_PORTS = NUM_PORTS / HALVES;
  localparam int unsigned HALF_QUEUES = NUM_QUEUES / HALVES;
  localparam int unsigned HALF_SHIFT = $clog2(HALVES);
  localparam int unsigned HALF_PORT_W = $clog2(HALF_PORTS);

  // Packets
  localparam int unsigned CELL_BYTES = 256;
  localparam int unsigned CELL_SHIFT = 8;
  localparam int unsigned MAX_PKT_BYTES = 9216;
  localparam int unsigned LEN_W = 14;
  localparam int unsigned MAX_PKT_CELLS = 36;
  localparam int unsigned PKT_CELLS_W = 6;
  localparam int unsigned RCOUNT_W = 3;
  localparam int unsigned TS_W = 16;

  // Egress credits, scheduler weights and quantum
  localparam int unsigned CREDIT_W = 8;
  localparam int unsigned WEIGHT_W = 7;
  localparam int unsigned QUANTUM_W = 20;
  localparam int unsigned MIN_QUANTUM = 18432;

  // Admission thresholds: alpha code c gives a limit of free x 2^c / 128, ALPHA_NONE no limit
  localparam int unsigned ALPHA_W = 4;
  localparam logic [ALPHA_W-1:0] ALPHA_MAX = 4'd10;
  localparam logic [ALPHA_W-1:0] ALPHA_NONE = 4'hf;
  localparam int unsigned PROB_W = 16;

  // PFC
  localparam int unsigned QUANTA_W = 16;
  localparam int unsigned REFRESH_W = 24;

  // Scheduler tiers and shapers, rates in 2^-16 bytes per cycle
  localparam int unsigned GUAR_W = 24;
  localparam int unsigned PERIOD_W = 24;
  localparam int unsigned RATE_W = 24;
  localparam int unsigned RATE_FRAC_W = 16;
  localparam int unsigned BURST_W = 20;

  // Aging
  localparam int unsigned AGE_TICK_W = 16;
  localparam int unsigned AGE_LIMIT_W = 15;
  localparam int unsigned MIN_AGE_TICK = 64;

  // Pause-storm watchdog
  localparam int unsigned WD_TIME_W = 24;

  // APB
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  typedef logic [CELL_W-1:0] cell_t;
  typedef logic [REPLICA_W-1:0] replica_t;
  typedef logic [NODE_W-1:0] node_t;
  typedef logic [QUEUE_W-1:0] queue_t;
  typedef logic [PORT_W-1:0] port_t;
  typedef logic [OCC_W-1:0] occ_t;
  typedef logic [IDS_W-1:0] ids_t;
  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [LANE_W-1:0] half_t;
  typedef logic [ALPHA_W-1:0] alpha_t;
  typedef logic [PROB_W-1:0] prob_t;
  typedef logic [RATE_W-1:0] rate_t;
  typedef logic [BURST_W-1:0] burst_t;

  typedef enum logic [1:0] {
    MODE_2X100G = 2'd0,
    MODE_4X50G  = 2'd1,
    MODE_8X25G  = 2'd2
  } breakout_e;

  // The two-lane build runs the same codes at twice the port speed: 4x100G and 8x50G.
  // Code 0 is refused there.
  localparam breakout_e MODE_4X100G = MODE_4X50G;
  localparam breakout_e MODE_8X50G = MODE_8X25G;
  localparam breakout_e RESET_MODE = LANES > 1 ? MODE_4X100G : MODE_2X100G;

  // Tier of a pop, carried from pick to the popped descriptor
  typedef enum logic [2:0] {
    TIER_STRICT = 3'd0,
    TIER_GUAR   = 3'd1,
    TIER_DWRR   = 3'd2,
    TIER_MAINT  = 3'd3,
    TIER_AGE    = 3'd4
  } tier_e;

  // Release tag, travels with every read address and comes back with its release
  typedef struct packed {
    logic                mcast;
    logic [RCOUNT_W-1:0] rcount_m1;
    logic [PORT_W-1:0]   src_port;
    logic [PRI_W-1:0]    pri;
    logic                resv;
  } tag_t;

  localparam int unsigned TAG_W = $bits(tag_t);

  // Packet descriptor, one per queue entry
  typedef struct packed {
    cell_t                  head;
    logic [LEN_W-1:0]       len;
    logic [PORT_W-1:0]      src_port;
    logic [PRI_W-1:0]       pri;
    logic                   mcast;
    logic [RCOUNT_W-1:0]    rcount_m1;
    logic [PKT_CELLS_W-1:0] resv_cells;
    logic                   ce;
    logic [TS_W-1:0]        timestamp;
  } desc_t;

  // Multicast packet in the replicator's side FIFO. A multicast descriptor always has
  // mcast set and no reserved cells, and its rcount_m1 follows from the mask, so none of
  // them is stored. The marks go to a RAM of their own, which keeps the entry within
  // one macro word.
  typedef struct packed {
    logic [CLASS_W-1:0]   tc;
    logic [NUM_PORTS-1:0] mask;
    cell_t                head;
    logic [LEN_W-1:0]     len;
    logic [PORT_W-1:0]    src_port;
    logic [PRI_W-1:0]     pri;
    logic [TS_W-1:0]      timestamp;
  } side_fields_t;


  // Admission event pulses, one bit each. A packet on the lane that its ingress port is not
  // bound to (EV_WRONG_LANE) can only happen in the two-lane build.
  typedef enum int unsigned {
    EV_ADMIT      = 0,
    EV_NO_SOP     = 1,
    EV_SOP_INSIDE = 2,
    EV_CELL_COUNT = 3,
    EV_BAD_LEN    = 4,
    EV_EMPTY_MASK = 5,
    EV_PORT_DOWN  = 6,
    EV_DISCARD    = 7,
    EV_MCAST      = 8,
    EV_THRESHOLD  = 9,
    EV_LOSSLESS   = 10,
    EV_ECN_MARK   = 11,
    EV_ECN_DROP   = 12,
    EV_WD_DROP    = 13,
    EV_WRONG_LANE = 14
  } adm_event_e;

  localparam int unsigned ADM_EV_W = 15;

  function automatic logic [PKT_CELLS_W-1:0] cells_of_len(input logic [LEN_W-1:0] len);
    logic [LEN_W-1:0] rounded;
    rounded = len + LEN_W'(CELL_BYTES - 1);
    return PKT_CELLS_W'(rounded >> CELL_SHIFT);
  endfunction

  function automatic logic [NUM_PORTS-1:0] ports_of_mode(input breakout_e mode);
    case (mode)
      MODE_2X100G: return 8'h03;
      MODE_4X50G:  return 8'h0f;
      MODE_8X25G:  return 8'hff;
      default:     return '0;
    endcase
  endfunction

  function automatic port_t port_of_queue(input queue_t queue);
    return port_t'(queue >> CLASS_W);
  endfunction

  function automatic logic mode_legal(input breakout_e mode);
    if (LANES > 1) return mode == MODE_4X100G || mode == MODE_8X50G;
    return mode == MODE_2X100G || mode == MODE_4X50G || mode == MODE_8X25G;
  endfunction

  // Enqueue lane of an ingress port
  function automatic lane_t lane_of_port(input port_t port);
    return LANES > 1 ? lane_t'(port[0]) : '0;
  endfunction

  // Dequeue half of an egress port and of a queue
  function automatic half_t half_of_port(input port_t port);
    return HALVES > 1 ? half_t'(port[0]) : '0;
  endfunction

  function automatic half_t half_of_queue(input queue_t queue);
    return half_of_port(port_of_queue(queue));
  endfunction

  // Ports and queues of a half by local index. A port's local index is its number
  // divided by HALVES, and a queue's is that of its port followed by its class.
  function automatic port_t half_port(input int unsigned half, input int unsigned index);
    return port_t'(index * HALVES + half);
  endfunction

  function automatic queue_t half_queue(input int unsigned half, input int unsigned index);
    return {half_port(half, index / NUM_CLASSES), CLASS_W'(index % NUM_CLASSES)};
  endfunction

  function automatic int unsigned port_in_half(input port_t port);
    return 32'(port >> HALF_SHIFT);
  endfunction

  function automatic int unsigned queue_in_half(input queue_t queue);
    return 32'({port_of_queue(queue) >> HALF_SHIFT, queue[CLASS_W-1:0]});
  endfunction

  // Halves that a port mask reaches
  function automatic logic [HALVES-1:0] halves_of_mask(input logic [NUM_PORTS-1:0] mask);
    logic [HALVES-1:0] halves;
    halves = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (mask[p]) halves[half_of_port(port_t'(p))] = 1'b1;
    end
    return halves;
  endfunction

  // Packet node of a replica
  function automatic node_t replica_node(input replica_t id);
    node_t node;
    node = node_t'(id);
    node[NODE_W-1] = 1'b1;
    return node;
  endfunction

  // Pops that go to the maintenance walker instead of an egress port
  function automatic logic maint_tier(input tier_e tier);
    return tier == TIER_MAINT || tier == TIER_AGE;
  endfunction

  // Reset size of the ingress pool
  // The reset settings have no minimums or headroom, so the in-flight term of the partition is
  // the 32 addresses an ingress side may hold, 9 undecided or dropped cells and twelve failed
  // packets, each once per enqueue lane. The pool takes the rest, which keeps the block inside
  // the partition from reset.
  localparam int unsigned RESET_INGRESS_HELD = 32 * LANES;
  localparam int unsigned UNDECIDED_AND_DROPPED = 9 * LANES;
  localparam int unsigned FAILED_PACKETS = 12 * LANES;
  localparam int unsigned RESET_IN_FLIGHT =
      RESET_INGRESS_HELD + UNDECIDED_AND_DROPPED + FAILED_PACKETS * MAX_PKT_CELLS;
  localparam int unsigned RESET_INGRESS_POOL =
      NUM_CELLS > RESET_IN_FLIGHT ? NUM_CELLS - RESET_IN_FLIGHT : 0;

endpackage
