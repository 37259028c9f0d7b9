// Shared sizes, fields and types of Ludza-TM
package ltm_pkg;

  // Buffer size, the reduced build is used for layout
`ifdef LTM_REDUCED
  localparam int unsigned NUM_CELLS = 2048;
  localparam int unsigned NUM_REPLICAS = 512;
`else
  localparam int unsigned NUM_CELLS = 16384;
  localparam int unsigned NUM_REPLICAS = 4096;
`endif

  localparam int unsigned CELL_W = $clog2(NUM_CELLS);
  localparam int unsigned NODE_W = CELL_W + 1;
  localparam int unsigned NUM_NODES = NUM_CELLS + NUM_REPLICAS;
  localparam int unsigned OCC_W = CELL_W + 1;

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

  // APB
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  typedef logic [CELL_W-1:0] cell_t;
  typedef logic [NODE_W-1:0] node_t;
  typedef logic [QUEUE_W-1:0] queue_t;
  typedef logic [PORT_W-1:0] port_t;
  typedef logic [OCC_W-1:0] occ_t;

  typedef enum logic [1:0] {
    MODE_2X100G = 2'd0,
    MODE_4X50G  = 2'd1,
    MODE_8X25G  = 2'd2
  } breakout_e;

  // Tier of a pop, carried from pick to the popped descriptor
  typedef enum logic [1:0] {
    TIER_STRICT = 2'd0,
    TIER_GUAR   = 2'd1,
    TIER_DWRR   = 2'd2,
    TIER_MAINT  = 2'd3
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


  // Admission event pulses, one bit each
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
    EV_THRESHOLD  = 9
  } adm_event_e;

  localparam int unsigned ADM_EV_W = 10;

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

endpackage
