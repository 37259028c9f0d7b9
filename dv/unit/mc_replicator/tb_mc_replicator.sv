// Multicast replicators and the replica id list against a reference of the side FIFOs,
// the ids and the reservations
module tb_mc_replicator;
  import ltm_pkg::*;

  localparam int unsigned REPLICA_COUNT_W = $clog2(NUM_PORTS + 1);
  // The free count saturates at what the packets of one cycle can take
  localparam int unsigned AVAILABLE_MAX = LANES * NUM_PORTS;
  localparam int unsigned AVAILABLE_W = $clog2(AVAILABLE_MAX + 1);
  localparam int unsigned ID_COUNT_W = $clog2(NUM_REPLICAS + 1);
  localparam int unsigned SIDE_DEPTH = NUM_REPLICAS / 2;
  localparam int unsigned SIDE_ADDR_W = $clog2(SIDE_DEPTH);
  localparam int unsigned DEEP_LEVEL = (SIDE_DEPTH / 4 < 256) ? SIDE_DEPTH / 4 : 256;
  localparam int unsigned RETURN_DELAY = 2;
  // A lane can lose one lone id to the other lane's turn on top of a refill gap
  localparam int unsigned STALL_LIMIT = (LANES > 1) ? 5 : 3;
  localparam longint PHASE_LIMIT = 200000;

  typedef struct {
    logic [CLASS_W-1:0]   tc;
    logic [NUM_PORTS-1:0] mask;
    logic [NUM_PORTS-1:0] left;
    logic [NUM_PORTS-1:0] marks;
    desc_t                desc;
    int unsigned          count;
    longint               due;
    bit                   cancel;
  } packet_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  ltm_link_if adm_link[LANES] ();
  ltm_link_if link[LANES] ();
  ltm_replica_if replica ();
  ltm_replica_take_if take[LANES] ();
  ltm_id_return_if ret[HALVES] ();
  ltm_port_if port[LANES] ();

  ltm_replica_ids u_ids (
      .clk    (clk),
      .rst_n  (rst_n),
      .replica(replica.repl),
      .take   (take),
      .ret    (ret)
  );

  // Inputs driven by the testbench and outputs seen, per lane and per half
  logic                       drv_link_valid [ LANES];
  cell_t                      drv_link_cell  [ LANES];
  cell_t                      drv_link_next  [ LANES];
  logic                       drv_app_valid  [ LANES];
  queue_t                     drv_app_queue  [ LANES];
  node_t                      drv_app_node   [ LANES];
  desc_t                      drv_app_desc   [ LANES];
  logic     [  NUM_PORTS-1:0] drv_app_mask   [ LANES];
  logic     [  NUM_PORTS-1:0] drv_app_marks  [ LANES];
  logic                       drv_ret_valid  [HALVES];
  replica_t                   drv_ret_id     [HALVES];

  logic                       out_link_valid [ LANES];
  cell_t                      out_link_cell  [ LANES];
  cell_t                      out_link_next  [ LANES];
  logic     [     HALVES-1:0] out_link_halves[ LANES];
  logic                       out_app_valid  [ LANES];
  queue_t                     out_app_queue  [ LANES];
  node_t                      out_app_node   [ LANES];
  desc_t                      out_app_desc   [ LANES];
  logic     [  NUM_PORTS-1:0] out_app_mask   [ LANES];
  logic     [  NUM_PORTS-1:0] out_idle       [ LANES];
  logic                       id_avail       [ LANES];
  logic                       id_need        [ LANES];
  logic                       id_take        [ LANES];

  logic                       dut_ram_read   [ LANES];
  logic                       dut_ram_write  [ LANES];
  logic     [SIDE_ADDR_W-1:0] dut_read_addr  [ LANES];
  logic     [SIDE_ADDR_W-1:0] dut_write_addr [ LANES];
  logic                       dut_ram_used   [ LANES];

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    ltm_mc_replicator #(
        .LANE(l)
    ) u_dut (
        .clk     (clk),
        .rst_n   (rst_n),
        .adm_link(adm_link[l].dst),
        .link    (link[l].src),
        .take    (take[l].repl),
        .port    (port[l].repl)
    );

    assign adm_link[l].link_valid  = drv_link_valid[l];
    assign adm_link[l].link_cell   = drv_link_cell[l];
    assign adm_link[l].link_next   = drv_link_next[l];
    assign adm_link[l].link_halves = '1;
    assign adm_link[l].app_valid   = drv_app_valid[l];
    assign adm_link[l].app_queue   = drv_app_queue[l];
    assign adm_link[l].app_node    = drv_app_node[l];
    assign adm_link[l].app_desc    = drv_app_desc[l];
    assign adm_link[l].app_mask    = drv_app_mask[l];
    assign adm_link[l].app_marks   = drv_app_marks[l];

    assign out_link_valid[l]       = link[l].link_valid;
    assign out_link_cell[l]        = link[l].link_cell;
    assign out_link_next[l]        = link[l].link_next;
    assign out_link_halves[l]      = link[l].link_halves;
    assign out_app_valid[l]        = link[l].app_valid;
    assign out_app_queue[l]        = link[l].app_queue;
    assign out_app_node[l]         = link[l].app_node;
    assign out_app_desc[l]         = link[l].app_desc;
    assign out_app_mask[l]         = link[l].app_mask;
    assign out_idle[l]             = port[l].repl_idle;
    assign id_avail[l]             = take[l].avail;
    assign id_need[l]              = take[l].need;
    assign id_take[l]              = take[l].take;

    assign dut_ram_read[l]         = u_dut.ram_read;
    assign dut_ram_write[l]        = u_dut.ram_write;
    assign dut_read_addr[l]        = u_dut.read_addr;
    assign dut_write_addr[l]       = u_dut.write_addr;
    assign dut_ram_used[l]         = u_dut.ram_count != '0;
  end

  for (genvar h = 0; h < HALVES; h++) begin : g_half
    assign ret[h].valid = drv_ret_valid[h];
    assign ret[h].id    = drv_ret_id[h];
  end

  // Reference: packets reserved and not yet appended and packets in the side FIFO of
  // each lane, ids handed out and the open reservations
  packet_t decided[LANES][$];
  packet_t side[LANES][$];
  bit id_held[NUM_REPLICAS];
  int unsigned held_ids[$];
  longint held_ready[$];
  int unsigned held_count;
  int unsigned resv_ids;

  // Registered outputs expected in the next cycle
  int unsigned exp_open;
  int unsigned exp_available;
  logic [NUM_PORTS-1:0] exp_idle[LANES];

  longint cycle = 0;
  int unsigned errors = 0;
  int unsigned stall_run[LANES];

  // Traffic settings, changed on the falling edge only
  int unsigned uc_rate = 0;
  int unsigned mc_rate = 0;
  int unsigned ret_rate = 0;
  int unsigned cancel_rate = 0;
  int unsigned link_rate = 0;
  int unsigned delay_max = 6;
  int unsigned count_max = NUM_PORTS;
  bit exhaust = 1'b0;

  // Lane 0 with its own multicast rate, and lane 1 with its own unicast rate and only
  // packets of every port, when set
  bit skew = 1'b0;
  int unsigned skew_mc_rate = 0;
  int unsigned skew_uc_rate = 0;

  // Cases seen, each must come up
  longint unicasts = 0;
  longint unicast_over_pending = 0;
  longint replicas = 0;
  longint packets = 0;
  longint cancels = 0;
  longint returns = 0;
  longint stalls = 0;
  longint drop_ids = 0;
  int unsigned cov_count[NUM_PORTS+1];
  int unsigned cov_avail_zero = 0;
  int unsigned cov_avail_part = 0;
  int unsigned cov_reserve_cancel = 0;
  int unsigned cov_push_cancel = 0;
  int unsigned cov_reset_busy = 0;
  int unsigned cov_reset_deep = 0;
  int unsigned cov_deep = 0;
  int unsigned cov_nearly_full = 0;
  int unsigned cov_back_to_back = 0;
  int unsigned cov_empty_arrival = 0;
  int unsigned cov_read_write = 0;
  int unsigned cov_read_after_write = 0;
  int unsigned cov_mixed_marks = 0;
  int unsigned max_side = 0;

  // Two-lane cases
  int unsigned cov_two_replicas = 0;
  int unsigned cov_two_returns = 0;
  int unsigned cov_two_reserves = 0;
  int unsigned cov_lane1_squeezed = 0;
  int unsigned cov_pair_past_ports = 0;
  int unsigned cov_lone_shared = 0;
  int unsigned cov_refill = 0;

  // Replica history for the back-to-back and empty-arrival cases
  bit last_was_final[LANES];
  longint last_final_cycle[LANES];
  longint empty_arrival_cycle[LANES];
  logic last_ram_write[LANES];
  logic [SIDE_ADDR_W-1:0] last_write_addr[LANES];

  function automatic void fail(input string what);
    errors++;
    $error("tb_mc_replicator: cycle %0d: %s", cycle, what);
  endfunction

  function automatic int unsigned side_total();
    int unsigned total;
    total = 0;
    for (int unsigned l = 0; l < LANES; l++) total += side[l].size();
    return total;
  endfunction

  function automatic int unsigned decided_total();
    int unsigned total;
    total = 0;
    for (int unsigned l = 0; l < LANES; l++) total += decided[l].size();
    return total;
  endfunction

  function automatic void model_clear();
    for (int unsigned l = 0; l < LANES; l++) begin
      decided[l].delete();
      side[l].delete();
      exp_idle[l] = '1;
      stall_run[l] = 0;
      last_was_final[l] = 1'b0;
      last_final_cycle[l] = -10;
      empty_arrival_cycle[l] = -10;
      last_ram_write[l] = 1'b0;
      last_write_addr[l] = '0;
    end
    held_ids.delete();
    held_ready.delete();
    foreach (id_held[i]) id_held[i] = 1'b0;
    held_count = 0;
    resv_ids = 0;
    exp_open = NUM_REPLICAS;
    exp_available = (NUM_REPLICAS > AVAILABLE_MAX) ? AVAILABLE_MAX : NUM_REPLICAS;
  endfunction

  // A multicast descriptor has no reserved cells and its marks beside it, as admission
  // builds it. Its source port belongs to the lane.
  function automatic desc_t random_desc(input bit mcast, input int unsigned count,
                                        input int unsigned lane);
    desc_t desc;
    desc.head       = cell_t'($urandom_range(NUM_CELLS - 1, 0));
    desc.len        = LEN_W'($urandom_range(MAX_PKT_BYTES, 1));
    desc.src_port   = port_t'($urandom);
    desc.pri        = PRI_W'($urandom);
    desc.mcast      = mcast;
    desc.rcount_m1  = mcast ? RCOUNT_W'(count - 1) : RCOUNT_W'(0);
    desc.resv_cells = mcast ? '0 : PKT_CELLS_W'($urandom_range(MAX_PKT_CELLS, 0));
    desc.ce         = mcast ? 1'b0 : 1'($urandom);
    desc.timestamp  = TS_W'($urandom);
    if (LANES > 1) desc.src_port[0] = 1'(lane);
    return desc;
  endfunction

  function automatic logic [NUM_PORTS-1:0] random_mask(input int unsigned count);
    logic [NUM_PORTS-1:0] mask;
    mask = '0;
    while ($countones(
        mask
    ) < count) begin
      mask[$urandom_range(NUM_PORTS-1, 0)] = 1'b1;
    end
    return mask;
  endfunction

  // Registered outputs against the values predicted one cycle earlier
  function automatic void check_registered();
    if (replica.available !== AVAILABLE_W'(exp_available)) begin
      fail($sformatf("available %0d, expected %0d", replica.available, exp_available));
    end
    for (int unsigned l = 0; l < LANES; l++) begin
      if (out_idle[l] !== exp_idle[l]) begin
        fail($sformatf("lane %0d: repl_idle %b, expected %b", l, out_idle[l], exp_idle[l]));
      end
    end
    if (exp_available == 0) cov_avail_zero++;
    if (exp_available > 0 && exp_available < NUM_PORTS) cov_avail_part++;
  endfunction

  // RAM cases of this cycle, read from the side FIFO's own enables
  function automatic void note_ram(input int unsigned lane);
    if (dut_ram_read[lane] === 1'b1 && dut_ram_write[lane] === 1'b1) cov_read_write++;
    if (dut_ram_read[lane] === 1'b1 && last_ram_write[lane]
        && dut_read_addr[lane] == last_write_addr[lane]) begin
      cov_read_after_write++;
    end
    last_ram_write[lane]  = (dut_ram_write[lane] === 1'b1);
    last_write_addr[lane] = dut_write_addr[lane];
  endfunction

  // Link path of one lane in this cycle: pass-through, one replica or nothing. Returns
  // whether the lane appended a replica.
  function automatic bit check_link(input int unsigned lane, input bit other_blocked);
    logic [NUM_PORTS-1:0] busy;
    logic in_unicast;
    logic in_mcast;
    bit appended;

    appended = 1'b0;
    in_unicast = drv_app_valid[lane] && drv_app_mask[lane] == '0;
    in_mcast = drv_app_valid[lane] && drv_app_mask[lane] != '0;

    busy = in_mcast ? drv_app_mask[lane] : '0;
    for (int i = 0; i < side[lane].size(); i++) busy |= side[lane][i].left;
    exp_idle[lane] = ~busy;

    if (out_link_valid[lane] !== drv_link_valid[lane]) begin
      fail("link write not passed through");
    end else if (drv_link_valid[lane] && (out_link_cell[lane] !== drv_link_cell[lane] ||
                 out_link_next[lane] !== drv_link_next[lane] || out_link_halves[lane] !== '1)) begin
      fail("link write fields changed");
    end

    if (in_unicast) begin
      unicasts++;
      if (side[lane].size() != 0) unicast_over_pending++;
      if (out_app_valid[lane] !== 1'b1 || out_app_queue[lane] !== drv_app_queue[lane] ||
          out_app_node[lane] !== drv_app_node[lane] || out_app_desc[lane] !== drv_app_desc[lane])
      begin
        fail("unicast append not passed through in its cycle");
      end
      stall_run[lane] = 0;
    end else if (out_app_valid[lane] === 1'b1) begin
      stall_run[lane] = 0;
      if (side[lane].size() == 0) begin
        fail("replica appended with no packet waiting");
      end else begin
        port_t port_expect;
        logic [REPLICA_W-1:0] id;
        appended = 1'b1;
        port_expect = '0;
        for (int p = NUM_PORTS - 1; p >= 0; p--) begin
          if (side[lane][0].left[p]) port_expect = port_t'(p);
        end
        id = out_app_node[lane][REPLICA_W-1:0];
        if (out_app_queue[lane] !== {port_expect, side[lane][0].tc}) begin
          fail($sformatf(
               "replica to queue %0d, expected %0d",
               out_app_queue[lane],
               {
                 port_expect, side[lane][0].tc
               }
               ));
        end
        begin
          desc_t expect_desc;
          expect_desc = side[lane][0].desc;
          expect_desc.ce = side[lane][0].marks[port_expect];
          if (out_app_desc[lane] !== expect_desc) begin
            fail("replica descriptor differs from its packet's with the replica's mark");
          end
        end
        if (side[lane][0].left == side[lane][0].mask && side[lane][0].marks != '0
            && side[lane][0].marks != side[lane][0].mask) begin
          cov_mixed_marks++;
        end
        if (out_app_node[lane] !== node_t'(REPLICA_BASE + id)) begin
          fail($sformatf("replica node %h is not a replica id", out_app_node[lane]));
        end else if (id_held[id]) begin
          fail($sformatf("replica id %0d handed out twice", id));
        end
        if (side[lane][0].left == side[lane][0].mask && last_was_final[lane]
            && last_final_cycle[lane] == cycle - 1) begin
          cov_back_to_back++;
        end
        if (side[lane][0].left == side[lane][0].mask && empty_arrival_cycle[lane] == cycle - 1)
        begin
          cov_empty_arrival++;
        end
        id_held[id] = 1'b1;
        held_ids.push_back(int'(id));
        held_ready.push_back(cycle + RETURN_DELAY);
        held_count++;
        resv_ids--;
        replicas++;
        side[lane][0].left[port_expect] = 1'b0;
        last_was_final[lane] = (side[lane][0].left == '0);
        if (last_was_final[lane]) begin
          last_final_cycle[lane] = cycle;
          void'(side[lane].pop_front());
        end
      end
    end else if (out_app_valid[lane] !== 1'b0) begin
      fail("app_valid unknown");
    end else if (side[lane].size() != 0) begin
      stalls++;
      if (id_avail[lane] !== 1'b0) begin
        fail("spare cycle left unused with a packet waiting and an id ready");
      end
      // A cycle in which the other lane held the turn but could not use it is not counted
      if (!other_blocked) begin
        stall_run[lane]++;
        if (stall_run[lane] > STALL_LIMIT) begin
          fail($sformatf("lane %0d: no replica appended for %0d spare cycles", lane, stall_run[lane]
               ));
        end
      end
    end

    if (out_app_valid[lane] === 1'b1 && out_app_mask[lane] !== '0) begin
      fail("append toward the queue link manager with a port mask");
    end

    if (in_mcast) begin
      packet_t packet;
      packet.tc = drv_app_queue[lane][CLASS_W-1:0];
      packet.mask = drv_app_mask[lane];
      packet.left = drv_app_mask[lane];
      packet.marks = drv_app_marks[lane];
      packet.desc = drv_app_desc[lane];
      packet.count = $countones(drv_app_mask[lane]);
      if (side[lane].size() == 0) empty_arrival_cycle[lane] = cycle;
      side[lane].push_back(packet);
      packets++;
      if (side[lane].size() > max_side) max_side = side[lane].size();
      if (side[lane].size() >= DEEP_LEVEL) cov_deep++;
      if (side[lane].size() + 8 >= SIDE_DEPTH) cov_nearly_full++;
    end
    return appended;
  endfunction

  // Link paths of every lane. A lane waiting on a lone id while the other lane held the
  // turn behind a unicast append is not stalled by the id list.
  function automatic void check_links();
    bit appended[LANES];
    for (int unsigned l = 0; l < LANES; l++) begin
      bit other_blocked;
      other_blocked = 1'b0;
      if (LANES > 1) begin
        int unsigned other;
        other = 1 - l;
        other_blocked = id_avail[other] === 1'b1 && id_take[other] !== 1'b1;
        if (id_need[l] === 1'b1 && id_need[other] === 1'b1 && id_avail[other] === 1'b1
            && id_avail[l] !== 1'b1) begin
          cov_lone_shared++;
        end
      end
      appended[l] = check_link(l, other_blocked);
    end
    if (LANES > 1 && appended[0] && appended[1]) cov_two_replicas++;
  endfunction

  // Reservations, cancels and returns of this cycle
  function automatic void take_events();
    int unsigned reserves;
    reserves = 0;
    for (int unsigned l = 0; l < LANES; l++) begin
      if (replica.reserve_valid[l]) begin
        resv_ids += replica.reserve_count[l];
        reserves++;
      end
      if (replica.cancel_valid[l]) begin
        resv_ids -= replica.cancel_count[l];
        cancels++;
        if (replica.reserve_valid[l]) cov_reserve_cancel++;
        if (drv_app_valid[l] && drv_app_mask[l] != '0) cov_push_cancel++;
      end
    end
    if (reserves > 1) cov_two_reserves++;
    for (int unsigned h = 0; h < HALVES; h++) begin
      if (drv_ret_valid[h]) begin
        if (!id_held[drv_ret_id[h]]) fail("testbench returned an id it does not hold");
        id_held[drv_ret_id[h]] = 1'b0;
        held_count--;
        returns++;
      end
    end
    if (HALVES > 1 && drv_ret_valid[0] && drv_ret_valid[1]) cov_two_returns++;
    exp_open = NUM_REPLICAS - held_count - resv_ids;
    exp_available = (exp_open > AVAILABLE_MAX) ? AVAILABLE_MAX : exp_open;
  endfunction

  // Inputs of the next cycle, as admission and the dequeue engine would drive them
  task automatic stimulate();
    logic app_valid[LANES];
    queue_t app_queue[LANES];
    node_t app_node[LANES];
    desc_t app_desc[LANES];
    logic [NUM_PORTS-1:0] app_mask[LANES];
    logic [NUM_PORTS-1:0] app_marks[LANES];
    logic reserve_valid[LANES];
    int unsigned reserve_count[LANES];
    logic cancel_valid[LANES];
    int unsigned cancel_count[LANES];
    logic return_valid[HALVES];
    int unsigned return_id[HALVES];
    int unsigned lane0_charge;
    int unsigned lane0_reserve;

    lane0_charge  = 0;
    lane0_reserve = 0;
    for (int unsigned l = 0; l < LANES; l++) begin
      app_valid[l] = 1'b0;
      app_queue[l] = '0;
      app_node[l] = '0;
      app_desc[l] = '0;
      app_mask[l] = '0;
      app_marks[l] = '0;
      reserve_valid[l] = 1'b0;
      reserve_count[l] = 0;
      cancel_valid[l] = 1'b0;
      cancel_count[l] = 0;
    end
    for (int unsigned h = 0; h < HALVES; h++) begin
      return_valid[h] = 1'b0;
      return_id[h] = 0;
    end

    for (int unsigned l = 0; l < LANES; l++) begin
      // Decision, reserving only what the registered count allows. Lane 1 counts lane 0's
      // multicast packet of the cycle at its full replica count, kept or not, and neither
      // lane sees more than one packet's ids.
      if ($urandom_range(99) < ((skew && l == 0) ? skew_mc_rate : mc_rate)) begin
        packet_t packet;
        int unsigned count;
        int unsigned room;
        count = $urandom_range(count_max, (skew && l == 1) ? NUM_PORTS : 2);
        // While running the ids out, never leave exactly one, which no packet can take
        if (exhaust && exp_open >= count + lane0_reserve && exp_open - count - lane0_reserve == 1)
        begin
          count = (count > 2) ? count - 1 : count + 1;
        end
        room = (exp_available > lane0_charge) ? exp_available - lane0_charge : 0;
        if (room > NUM_PORTS) room = NUM_PORTS;
        if (l == 0) lane0_charge = count;
        if (count > room) begin
          drop_ids++;
          if (l == 1 && count <= exp_available) cov_lane1_squeezed++;
        end else begin
          packet.count = count;
          packet.mask = random_mask(count);
          packet.left = packet.mask;
          packet.marks = packet.mask & NUM_PORTS'($urandom);
          packet.tc = CLASS_W'($urandom);
          packet.desc = random_desc(1'b1, count, l);
          packet.due = cycle + 1 + longint'($urandom_range(delay_max, 1));
          packet.cancel = $urandom_range(99) < cancel_rate;
          decided[l].push_back(packet);
          reserve_valid[l] = 1'b1;
          reserve_count[l] = count;
          if (l == 0) lane0_reserve = count;
          if (l == 1 && lane0_reserve + count > NUM_PORTS) cov_pair_past_ports++;
          cov_count[count]++;
        end
      end

      // Due packets in decision order, a cancel and an append in one cycle at most
      if (decided[l].size() != 0 && decided[l][0].due <= cycle + 1 && decided[l][0].cancel) begin
        cancel_valid[l] = 1'b1;
        cancel_count[l] = decided[l][0].count;
        void'(decided[l].pop_front());
      end
      if (decided[l].size() != 0 && decided[l][0].due <= cycle + 1 && !decided[l][0].cancel) begin
        app_valid[l] = 1'b1;
        app_queue[l] = {port_t'($urandom), decided[l][0].tc};
        app_node[l]  = node_t'($urandom);
        app_desc[l]  = decided[l][0].desc;
        app_mask[l]  = decided[l][0].mask;
        app_marks[l] = decided[l][0].marks;
        void'(decided[l].pop_front());
      end

      if (!app_valid[l] && $urandom_range(99) < ((skew && l == 1) ? skew_uc_rate : uc_rate)) begin
        app_valid[l] = 1'b1;
        app_queue[l] = queue_t'($urandom);
        app_desc[l]  = random_desc(1'b0, 1, l);
        app_node[l]  = {1'b0, app_desc[l].head};
      end
    end

    // Ids back in random order, each some cycles after its append, one per half
    for (int unsigned h = 0; h < HALVES; h++) begin
      if (held_ids.size() != 0 && $urandom_range(99) < ret_rate) begin
        int unsigned index;
        index = $urandom_range(held_ids.size() - 1, 0);
        if (held_ready[index] <= cycle) begin
          return_valid[h] = 1'b1;
          return_id[h] = held_ids[index];
          held_ids.delete(index);
          held_ready.delete(index);
        end
      end
    end

    for (int unsigned l = 0; l < LANES; l++) begin
      drv_link_valid[l] <= $urandom_range(99) < link_rate;
      drv_link_cell[l] <= cell_t'($urandom);
      drv_link_next[l] <= cell_t'($urandom);
      drv_app_valid[l] <= app_valid[l];
      drv_app_queue[l] <= app_queue[l];
      drv_app_node[l] <= app_node[l];
      drv_app_desc[l] <= app_desc[l];
      drv_app_mask[l] <= app_mask[l];
      drv_app_marks[l] <= app_marks[l];
      replica.reserve_valid[l] <= reserve_valid[l];
      replica.reserve_count[l] <= REPLICA_COUNT_W'(reserve_count[l]);
      replica.cancel_valid[l] <= cancel_valid[l];
      replica.cancel_count[l] <= REPLICA_COUNT_W'(cancel_count[l]);
    end
    for (int unsigned h = 0; h < HALVES; h++) begin
      drv_ret_valid[h] <= return_valid[h];
      drv_ret_id[h] <= REPLICA_W'(return_id[h]);
    end
  endtask

  task automatic drive_idle();
    for (int unsigned l = 0; l < LANES; l++) begin
      drv_link_valid[l] <= 1'b0;
      drv_link_cell[l]  <= '0;
      drv_link_next[l]  <= '0;
      drv_app_valid[l]  <= 1'b0;
      drv_app_queue[l]  <= '0;
      drv_app_node[l]   <= '0;
      drv_app_desc[l]   <= '0;
      drv_app_mask[l]   <= '0;
      drv_app_marks[l]  <= '0;
    end
    replica.reserve_valid <= '0;
    replica.reserve_count <= '0;
    replica.cancel_valid  <= '0;
    replica.cancel_count  <= '0;
    for (int unsigned h = 0; h < HALVES; h++) begin
      drv_ret_valid[h] <= 1'b0;
      drv_ret_id[h] <= '0;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      if (side_total() != 0) cov_reset_busy++;
      for (int unsigned l = 0; l < LANES; l++) begin
        if (side[l].size() >= DEEP_LEVEL && dut_ram_used[l]) cov_reset_deep++;
      end
      model_clear();
      drive_idle();
    end else begin
      check_registered();
      for (int unsigned l = 0; l < LANES; l++) note_ram(l);
      check_links();
      take_events();
      stimulate();
    end
    cycle++;
  end

  // Test steps
  task automatic traffic(input int unsigned uc, input int unsigned mc, input int unsigned ret,
                         input int unsigned cancel);
    @(negedge clk);
    uc_rate = uc;
    mc_rate = mc;
    ret_rate = ret;
    cancel_rate = cancel;
    link_rate = 50;
  endtask

  task automatic run(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic pulse_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_for(input string what, ref int unsigned seen);
    longint start;
    start = cycle;
    while (seen == 0) begin
      @(negedge clk);
      if (cycle - start > PHASE_LIMIT) begin
        fail($sformatf("%s never seen", what));
        return;
      end
    end
  endtask

  task automatic wait_depth(input int unsigned depth);
    longint start;
    start = cycle;
    while (side[0].size() < depth) begin
      @(negedge clk);
      if (cycle - start > PHASE_LIMIT) begin
        fail($sformatf("side FIFO never held %0d packets", depth));
        return;
      end
    end
  endtask

  task automatic drain();
    longint start;
    traffic(0, 0, 100, 0);
    start = cycle;
    while (decided_total() != 0 || side_total() != 0 || held_count != 0 || held_ids.size() != 0)
    begin
      @(negedge clk);
      if (cycle - start > PHASE_LIMIT) begin
        fail("drain did not finish");
        return;
      end
    end
    run(4);
  endtask

  function automatic void check_empty(input string when);
    if (replica.available !== AVAILABLE_W'(AVAILABLE_MAX)) begin
      fail($sformatf("%s: available %0d", when, replica.available));
    end
    for (int unsigned l = 0; l < LANES; l++) begin
      if (out_idle[l] !== '1) fail($sformatf("%s: lane %0d idle %b", when, l, out_idle[l]));
    end
    if (u_ids.id_free_count !== ID_COUNT_W'(NUM_REPLICAS)) begin
      fail($sformatf("%s: %0d ids free of %0d", when, u_ids.id_free_count, NUM_REPLICAS));
    end
  endfunction

  // Both lists handed out every id they held
  int unsigned cov_lists_empty = 0;

  always @(posedge clk) begin
    if (rst_n && u_ids.id_free_count == '0) cov_lists_empty++;
  end

  initial begin
    pulse_reset();
    run(4);

    // Unicast alone, then mixed traffic with cancels
    traffic(60, 0, 0, 0);
    run(2000);
    traffic(50, 25, 60, 10);
    run(20000);
    traffic(20, 40, 80, 5);
    run(10000);

    // Sparse multicast, so packets often arrive into an empty side FIFO
    traffic(30, 8, 90, 0);
    run(5000);

    // Multicast in nearly every cycle: the side FIFO grows deep into the RAM while
    // unicast takes the few spare cycles
    traffic(60, 100, 100, 2);
    wait_depth(DEEP_LEVEL);
    run(3000);
    traffic(95, 30, 100, 2);
    run(3000);

    drain();

    // Two-replica packets in every cycle from an empty side FIFO fill the stage, so the
    // RAM takes a packet and reads it back the next cycle. Then unicast slows the
    // replicas until the side FIFO nearly fills before the ids run out.
    count_max = 2;
    delay_max = 1;
    traffic(0, 100, 100, 0);
    run(500);
    traffic(50, 100, 100, 0);
    wait_for("side FIFO within 8 packets of full", cov_nearly_full);
    run(2000);
    count_max = NUM_PORTS;
    delay_max = 6;
    drain();
    check_empty("after the deep phase");

    // No returns until the ids run out, then back to returns
    traffic(10, 100, 0, 5);
    exhaust = 1'b1;
    wait_for("zero available ids", cov_avail_zero);
    run(500);
    exhaust = 1'b0;
    traffic(40, 60, 90, 5);
    run(5000);
    drain();
    check_empty("after drain");

    // Reset in mid-replication, first with a few packets waiting, then with a deep side FIFO
    traffic(80, 80, 50, 5);
    run(2000);
    wait_depth(4);
    traffic(0, 0, 0, 0);
    pulse_reset();
    run(2);
    check_empty("after reset");
    traffic(40, 100, 100, 5);
    wait_depth(DEEP_LEVEL);
    pulse_reset();
    run(2);
    check_empty("after reset of a deep side FIFO");
    traffic(30, 40, 70, 10);
    run(10000);
    drain();
    check_empty("at the end");

    if (LANES > 1) begin
      // Both lanes replicating at once with two returns a cycle, then every id handed out
      // with no returns and the lists filled again by returns alone, twice over
      traffic(20, 100, 100, 0);
      run(5000);
      drain();
      for (int unsigned round = 0; round < 2; round++) begin
        // Starting from every id free, so the count never stops at one. In the second round
        // lane 1 holds most ids and takes them faster, so it runs its own list dry while
        // both lanes still need ids. Lane 1 gets a whole packet's ids beside lane 0's, so
        // lane 0 reserves in most cycles to be still waiting by then.
        traffic(round == 0 ? 5 : 70, 100, 0, 0);
        skew = round == 1;
        skew_mc_rate = 60;
        skew_uc_rate = 5;
        exhaust = 1'b1;
        cov_avail_zero = 0;
        cov_lists_empty = 0;
        wait_for("zero available ids with both lanes replicating", cov_avail_zero);
        wait_for("every id handed out", cov_lists_empty);
        exhaust = 1'b0;
        skew = 1'b0;
        drain();
        check_empty("after the ids ran out");
        cov_refill++;
      end
      traffic(50, 60, 100, 5);
      run(10000);
      drain();
      check_empty("at the end of the two-lane cases");
    end

    for (int unsigned count = 2; count <= NUM_PORTS; count++) begin
      if (cov_count[count] == 0) fail($sformatf("no packet of %0d replicas", count));
    end
    if (cov_avail_part == 0) fail("available never between 1 and 7");
    if (cov_reserve_cancel == 0) fail("no reserve and cancel in one cycle");
    if (cov_push_cancel == 0) fail("no append and cancel in one cycle");
    if (cov_reset_busy == 0) fail("no reset with packets in the side FIFO");
    if (cov_reset_deep == 0) fail("no reset with a deep side FIFO");
    if (cov_deep == 0) fail("side FIFO never deep");
    if (cov_back_to_back == 0) fail("no packet replicated right after the one before");
    if (cov_empty_arrival == 0)
      fail("no packet replicated right after arriving into an empty FIFO");
    if (cov_read_write == 0) fail("no RAM read and write in one cycle");
    if (cov_read_after_write == 0) fail("no RAM read of the entry written the cycle before");
    if (cov_mixed_marks == 0) fail("no packet with marked and unmarked replicas");
    if (unicast_over_pending == 0) fail("no unicast while replicas waited");
    if (drop_ids == 0) fail("no drop for lack of ids");
    if (LANES > 1) begin
      if (cov_two_replicas == 0) fail("no two replicas appended in one cycle");
      if (cov_two_returns == 0) fail("no two returns in one cycle");
      if (cov_two_reserves == 0) fail("no two reserves in one cycle");
      if (cov_lane1_squeezed == 0) fail("no lane 1 drop for lane 0's charge of the cycle");
      if (cov_pair_past_ports == 0) fail("no two reserves of more than one packet's ids together");
      if (cov_lone_shared == 0) fail("no lone id offered to one of two lanes that needed one");
      if (cov_refill == 0) fail("ids never ran out and came back");
    end

    $display("tb_mc_replicator: %0d lanes, %0d cycles, %0d unicast (%0d ahead of waiting replicas)",
             LANES, cycle, unicasts, unicast_over_pending);
    $display("tb_mc_replicator: %0d packets, %0d replicas, %0d cancels, %0d returns", packets,
             replicas, cancels, returns);
    $display("tb_mc_replicator: side FIFO up to %0d of %0d packets, %0d drops for ids, %0d stalls",
             max_side, SIDE_DEPTH, drop_ids, stalls);
    $display("tb_mc_replicator: %0d back-to-back packets, %0d arrivals into an empty FIFO",
             cov_back_to_back, cov_empty_arrival);
    $display("tb_mc_replicator: RAM read and write in one cycle %0d, read after write %0d",
             cov_read_write, cov_read_after_write);
    $display("tb_mc_replicator: %0d packets with marked and unmarked replicas", cov_mixed_marks);
    if (LANES > 1) begin
      $display(
          "tb_mc_replicator: %0d cycles with two replicas, %0d with two returns, %0d with two reserves",
          cov_two_replicas, cov_two_returns, cov_two_reserves);
      $display("tb_mc_replicator: %0d lane 1 drops for lane 0's charge, %0d lone ids shared",
               cov_lane1_squeezed, cov_lone_shared);
      $display("tb_mc_replicator: %0d cycles with two reserves of more than %0d ids together",
               cov_pair_past_ports, NUM_PORTS);
    end
    if (errors != 0) begin
      $fatal(1, "tb_mc_replicator: FAIL, %0d mismatches", errors);
    end
    $display("tb_mc_replicator: PASS");
    $finish;
  end

endmodule
