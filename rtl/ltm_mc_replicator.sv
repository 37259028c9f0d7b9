// Multicast replicator of one enqueue lane, on the link path between admission and the
// queue link manager. Cell-link writes and unicast appends pass straight through. A multicast
// append waits in a side FIFO of NUM_REPLICAS / 2 packets in a two-port RAM, and in every
// cycle without a unicast append we append one replica of the head packet, lowest port
// first, under an id taken from the replica id list. The head packet and up to two behind it
// sit in flops, so the next packet is ready in the cycle after the last replica. Each
// replica carries its own ECN mark, kept in a narrow RAM beside the side FIFO.
module ltm_mc_replicator
  import ltm_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input logic                    clk,
    input logic                    rst_n,
          ltm_link_if.dst          adm_link,
          ltm_link_if.src          link,
          ltm_replica_take_if.repl take,
          ltm_port_if.repl         port
);

  if (LANE >= LANES) begin : g_lane_check
    $error("ltm_mc_replicator: LANE %0d in a build of %0d lanes", LANE, LANES);
  end

  localparam int unsigned SIDE_DEPTH = NUM_REPLICAS / 2;
  localparam int unsigned SIDE_ADDR_W = $clog2(SIDE_DEPTH);
  localparam int unsigned SIDE_COUNT_W = $clog2(SIDE_DEPTH + 1);
  localparam int unsigned STAGE_DEPTH = 3;
  localparam int unsigned STAGE_COUNT_W = 2;
  localparam int unsigned PENDING_W = $clog2(SIDE_DEPTH + 1);

  typedef logic [PENDING_W-1:0] pending_t;
  typedef logic [SIDE_ADDR_W-1:0] side_addr_t;
  typedef logic [SIDE_COUNT_W-1:0] side_count_t;
  typedef logic [STAGE_COUNT_W-1:0] stage_count_t;

  typedef struct packed {
    side_fields_t         fields;
    logic [NUM_PORTS-1:0] marks;
  } side_entry_t;

  typedef struct packed {
    logic [CLASS_W-1:0] tc;
    desc_t              desc;
  } packet_t;

  // Input appends
  logic                         in_unicast;
  logic                         in_mcast;
  side_entry_t                  in_entry;

  // Show-ahead stage, entry 0 is the head packet
  side_entry_t                  stage          [STAGE_DEPTH];
  side_entry_t                  stage_next     [STAGE_DEPTH];
  stage_count_t                 stage_count;
  stage_count_t                 stage_kept;
  stage_count_t                 push_slot;
  logic                         stage_room;
  logic                         side_bypass;

  // Packets behind the stage in the RAM
  side_addr_t                   read_addr;
  side_addr_t                   write_addr;
  side_count_t                  ram_count;
  logic                         ram_read;
  logic                         ram_write;
  logic                         read_pending;
  side_entry_t                  read_entry;

  // Head packet
  packet_t                      head;
  logic                         side_empty;
  logic                         side_pop;
  logic         [NUM_PORTS-1:0] head_done;
  logic         [NUM_PORTS-1:0] head_left;
  logic         [NUM_PORTS-1:0] head_pick;
  port_t                        head_port;
  logic                         head_last;
  logic         [ RCOUNT_W-1:0] head_rcount_m1;

  // Replica appends and ids
  logic                         replica_go;
  logic                         id_valid;
  replica_t                     id_entry;

  // Replicas held per port
  pending_t                     pending        [  NUM_PORTS];

  // Input appends
  assign in_unicast = adm_link.app_valid && (adm_link.app_mask == '0);
  assign in_mcast   = adm_link.app_valid && (adm_link.app_mask != '0);

  always_comb begin
    in_entry.fields.tc        = adm_link.app_queue[CLASS_W-1:0];
    in_entry.fields.mask      = adm_link.app_mask;
    in_entry.fields.head      = adm_link.app_desc.head;
    in_entry.fields.len       = adm_link.app_desc.len;
    in_entry.fields.src_port  = adm_link.app_desc.src_port;
    in_entry.fields.pri       = adm_link.app_desc.pri;
    in_entry.fields.timestamp = adm_link.app_desc.timestamp;
    in_entry.marks            = adm_link.app_marks;
  end

  // Stage room and RAM reads, from registered counts only. A read is issued while
  // the stage and the read in flight leave a free entry, which keeps a packet behind
  // the head at every pop, because a head takes at least two cycles.
  assign side_empty = (stage_count == '0);
  assign stage_room = ({1'b0, stage_count} + 3'(read_pending)) < 3'(STAGE_DEPTH);
  assign ram_read = stage_room && (ram_count != '0);

  // A packet skips the RAM only when the RAM holds nothing older. This cycle's pop is
  // not counted as room, which keeps the RAM write enable off the unicast path.
  assign side_bypass = in_mcast && stage_room && (ram_count == '0);
  assign ram_write = in_mcast && !side_bypass;

  ltm_ram_1r1w #(
      .DEPTH(SIDE_DEPTH),
      .WIDTH($bits(side_fields_t))
  ) u_side_ram (
      .clk    (clk),
      .rd_en  (ram_read),
      .rd_addr(read_addr),
      .rd_data(read_entry.fields),
      .wr_en  (ram_write),
      .wr_addr(write_addr),
      .wr_data(in_entry.fields)
  );

  ltm_ram_1r1w #(
      .DEPTH(SIDE_DEPTH),
      .WIDTH(NUM_PORTS)
  ) u_mark_ram (
      .clk    (clk),
      .rd_en  (ram_read),
      .rd_addr(read_addr),
      .rd_data(read_entry.marks),
      .wr_en  (ram_write),
      .wr_addr(write_addr),
      .wr_data(in_entry.marks)
  );

  // Stage update: shift on a pop, then the returned RAM entry, then a bypassed push
  assign stage_kept = stage_count - stage_count_t'(side_pop);
  assign push_slot  = stage_kept + stage_count_t'(read_pending);

  always_comb begin
    for (int unsigned slot = 0; slot < STAGE_DEPTH; slot++) begin
      if (read_pending && stage_kept == stage_count_t'(slot)) begin
        stage_next[slot] = read_entry;
      end else if (side_bypass && push_slot == stage_count_t'(slot)) begin
        stage_next[slot] = in_entry;
      end else if (side_pop && slot + 1 < STAGE_DEPTH) begin
        stage_next[slot] = stage[slot+1];
      end else begin
        stage_next[slot] = stage[slot];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < STAGE_DEPTH; slot++) begin
      stage[slot] <= stage_next[slot];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_count  <= '0;
      read_pending <= 1'b0;
      read_addr    <= '0;
      write_addr   <= '0;
      ram_count    <= '0;
    end else begin
      stage_count  <= push_slot + stage_count_t'(side_bypass);
      read_pending <= ram_read;
      read_addr    <= read_addr + side_addr_t'(ram_read);
      write_addr   <= write_addr + side_addr_t'(ram_write);
      ram_count    <= ram_count + side_count_t'(ram_write) - side_count_t'(ram_read);
    end
  end

  // Head packet as a descriptor
  always_comb begin
    head_rcount_m1 = '1;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      head_rcount_m1 = head_rcount_m1 + RCOUNT_W'(stage[0].fields.mask[p]);
    end
  end

  always_comb begin
    head.tc              = stage[0].fields.tc;
    head.desc.head       = stage[0].fields.head;
    head.desc.len        = stage[0].fields.len;
    head.desc.src_port   = stage[0].fields.src_port;
    head.desc.pri        = stage[0].fields.pri;
    head.desc.mcast      = 1'b1;
    head.desc.rcount_m1  = head_rcount_m1;
    head.desc.resv_cells = '0;
    head.desc.ce         = (stage[0].marks & head_pick) != '0;
    head.desc.timestamp  = stage[0].fields.timestamp;
  end

  // Lowest port of the head packet not yet appended
  assign head_left = stage[0].fields.mask & ~head_done;

  always_comb begin
    head_pick = '0;
    head_port = '0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      if (head_left[p]) begin
        head_pick    = '0;
        head_pick[p] = 1'b1;
        head_port    = port_t'(p);
      end
    end
  end

  assign head_last  = (head_left & ~head_pick) == '0;

  // Replica appends take the cycles that no unicast append wants
  assign replica_go = !in_unicast && !side_empty && id_valid;
  assign side_pop   = replica_go && head_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_done <= '0;
    end else if (side_pop) begin
      head_done <= '0;
    end else if (replica_go) begin
      head_done <= head_done | head_pick;
    end
  end

  // Link path toward the queue link manager
  assign link.link_valid = adm_link.link_valid;
  assign link.link_cell = adm_link.link_cell;
  assign link.link_next = adm_link.link_next;
  assign link.link_halves = adm_link.link_halves;
  assign link.app_valid = in_unicast || replica_go;
  assign link.app_queue = in_unicast ? adm_link.app_queue : {head_port, head.tc};
  assign link.app_node = in_unicast ? adm_link.app_node : replica_node(id_entry);
  assign link.app_desc = in_unicast ? adm_link.app_desc : head.desc;
  assign link.app_mask = '0;
  assign link.app_marks = '0;

  // Replica ids from the id list
  assign id_valid = take.avail;
  assign id_entry = take.id;
  assign take.take = replica_go;
  assign take.need = !side_empty;

  // Idle report: replicas still held for each port, one cycle late
  logic [NUM_PORTS-1:0] arrive;
  logic [NUM_PORTS-1:0] leave;
  logic [NUM_PORTS-1:0] held;

  assign arrive = in_mcast ? adm_link.app_mask : '0;
  assign leave  = replica_go ? head_pick : '0;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign held[p] = (pending[p] != '0) || arrive[p];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pending[p] <= '0;
      end else begin
        pending[p] <= pending[p] + pending_t'(arrive[p]) - pending_t'(leave[p]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port.repl_idle <= '1;
    end else begin
      port.repl_idle <= ~held;
    end
  end

endmodule
