// Multicast replicator on the link path between admission and the queue link
// manager. Cell-link writes and unicast appends pass straight through. A
// multicast append waits in a side FIFO, and in every cycle without a unicast
// append we append one replica of the head packet, lowest port first, under a
// replica id from a second free list. Admission reserves the ids and the FIFO
// slot before it admits, so the enqueue stream is never held up here.
module ltm_mc_replicator
  import ltm_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          ltm_link_if.dst     adm_link,
          ltm_link_if.src     link,
          ltm_replica_if.repl replica,
          ltm_port_if.repl    port
);

  localparam int unsigned SIDE_DEPTH = replica.SIDE_DEPTH;
  localparam int unsigned SLOT_COUNT_W = replica.SLOT_COUNT_W;
  localparam int unsigned REPLICA_COUNT_W = replica.REPLICA_COUNT_W;
  localparam int unsigned ID_COUNT_W = $clog2(NUM_REPLICAS + 1);
  localparam int unsigned PENDING_W = $clog2(SIDE_DEPTH + 1);
  localparam int unsigned DELTA_W = REPLICA_COUNT_W + 2;
  localparam int unsigned FREE_LANES = 2;

  typedef logic [ID_COUNT_W-1:0] id_count_t;
  typedef logic [PENDING_W-1:0] pending_t;
  typedef logic signed [DELTA_W-1:0] delta_t;

  typedef struct packed {
    logic [CLASS_W-1:0]   tc;
    logic [NUM_PORTS-1:0] mask;
    desc_t                desc;
  } side_entry_t;

  // Input appends
  logic                           in_unicast;
  logic                           in_mcast;
  side_entry_t                    in_entry;

  // Side FIFO and its head packet
  side_entry_t                    head;
  logic                           side_empty;
  logic                           side_full;
  logic        [SLOT_COUNT_W-1:0] side_count;
  logic                           side_pop;
  logic        [   NUM_PORTS-1:0] head_done;
  logic        [   NUM_PORTS-1:0] head_left;
  logic        [   NUM_PORTS-1:0] head_pick;
  port_t                          head_port;
  logic                           head_last;

  // Replica appends and ids
  logic                           replica_go;
  logic                           id_valid;
  logic        [   REPLICA_W-1:0] id_entry;
  logic        [  FREE_LANES-1:0] id_push_valid;
  logic        [   REPLICA_W-1:0] id_push_entry  [FREE_LANES];
  logic        [  ID_COUNT_W-1:0] id_free_count;

  // Reservations
  id_count_t                      id_open;
  id_count_t                      id_open_next;
  delta_t                         id_delta;
  logic        [SLOT_COUNT_W-1:0] slot_open;
  logic        [SLOT_COUNT_W-1:0] slot_open_next;

  // Replicas held per port
  pending_t                       pending        [ NUM_PORTS];

  // Input appends
  assign in_unicast = adm_link.app_valid && (adm_link.app_mask == '0);
  assign in_mcast   = adm_link.app_valid && (adm_link.app_mask != '0);

  always_comb begin
    in_entry.tc   = adm_link.app_queue[CLASS_W-1:0];
    in_entry.mask = adm_link.app_mask;
    in_entry.desc = adm_link.app_desc;
  end

  // Side FIFO of multicast packets
  ltm_fifo #(
      .DEPTH(SIDE_DEPTH),
      .WIDTH($bits(side_entry_t))
  ) u_side (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (in_mcast),
      .push_data(in_entry),
      .pop      (side_pop),
      .pop_data (head),
      .empty    (side_empty),
      .full     (side_full),
      .count    (side_count)
  );

  // Lowest port of the head packet not yet appended
  assign head_left = head.mask & ~head_done;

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
  assign link.app_valid = in_unicast || replica_go;
  assign link.app_queue = in_unicast ? adm_link.app_queue : {head_port, head.tc};
  assign link.app_node = in_unicast ? adm_link.app_node : {1'b1, CELL_W'(id_entry)};
  assign link.app_desc = in_unicast ? adm_link.app_desc : head.desc;
  assign link.app_mask = '0;

  // Replica ids, returned by the dequeue engine on the first lane
  assign id_push_valid = {1'b0, replica.return_valid};
  assign id_push_entry[0] = replica.return_id;
  assign id_push_entry[1] = '0;

  ltm_free_list #(
      .WIDTH(REPLICA_W),
      .COUNT(NUM_REPLICAS)
  ) u_id_list (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(id_push_valid),
      .push_entry(id_push_entry),
      .pop_valid (id_valid),
      .pop_ready (replica_go),
      .pop_entry (id_entry),
      .free_count(id_free_count)
  );

  // Ids and slots open to admission. An appended replica spends an id that was
  // reserved, so it leaves the open count alone.
  always_comb begin
    id_delta = delta_t'(replica.return_valid);
    if (replica.cancel_valid) begin
      id_delta = id_delta + delta_t'(replica.cancel_count);
    end
    if (replica.reserve_valid) begin
      id_delta = id_delta - delta_t'(replica.reserve_count);
    end
    id_open_next = id_open + {{(ID_COUNT_W - DELTA_W) {id_delta[DELTA_W-1]}}, id_delta};

    slot_open_next = slot_open + SLOT_COUNT_W'(replica.cancel_valid) + SLOT_COUNT_W'(side_pop)
        - SLOT_COUNT_W'(replica.reserve_valid);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_open           <= id_count_t'(NUM_REPLICAS);
      slot_open         <= SLOT_COUNT_W'(SIDE_DEPTH);
      replica.available <= REPLICA_COUNT_W'(NUM_PORTS);
    end else begin
      id_open   <= id_open_next;
      slot_open <= slot_open_next;
      if (id_open_next >= id_count_t'(NUM_PORTS)) begin
        replica.available <= REPLICA_COUNT_W'(NUM_PORTS);
      end else begin
        replica.available <= REPLICA_COUNT_W'(id_open_next);
      end
    end
  end

  assign replica.slots = slot_open;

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
