// Multicast replicator against a reference of the side FIFO, the ids and the reservations
module tb_mc_replicator;
  import ltm_pkg::*;

  localparam int unsigned REPLICA_COUNT_W = $clog2(NUM_PORTS + 1);
  localparam int unsigned ID_COUNT_W = $clog2(NUM_REPLICAS + 1);
  localparam int unsigned SIDE_DEPTH = NUM_REPLICAS / 2;
  localparam int unsigned DEEP_LEVEL = (SIDE_DEPTH / 4 < 256) ? SIDE_DEPTH / 4 : 256;
  localparam int unsigned RETURN_DELAY = 2;
  localparam int unsigned STALL_LIMIT = 3;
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

  ltm_link_if adm_link ();
  ltm_link_if link ();
  ltm_replica_if replica ();
  ltm_port_if port ();

  ltm_mc_replicator u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .adm_link(adm_link.dst),
      .link    (link.src),
      .replica (replica.repl),
      .port    (port.repl)
  );

  // Reference: packets reserved and not yet appended, packets in the side FIFO,
  // ids handed out and the open reservations
  packet_t decided[$];
  packet_t side[$];
  bit id_held[NUM_REPLICAS];
  int unsigned held_ids[$];
  longint held_ready[$];
  int unsigned held_count;
  int unsigned resv_ids;

  // Registered outputs expected in the next cycle
  int unsigned exp_open;
  int unsigned exp_available;
  logic [NUM_PORTS-1:0] exp_idle;

  longint cycle = 0;
  int unsigned errors = 0;
  int unsigned stall_run = 0;

  // Traffic settings, changed on the falling edge only
  int unsigned uc_rate = 0;
  int unsigned mc_rate = 0;
  int unsigned ret_rate = 0;
  int unsigned cancel_rate = 0;
  int unsigned link_rate = 0;
  int unsigned delay_max = 6;
  int unsigned count_max = NUM_PORTS;
  bit exhaust = 1'b0;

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

  // Replica history for the back-to-back and empty-arrival cases
  bit last_was_final = 1'b0;
  longint last_final_cycle = -10;
  longint empty_arrival_cycle = -10;
  logic last_ram_write = 1'b0;
  logic [$clog2(SIDE_DEPTH)-1:0] last_write_addr = '0;

  function automatic void fail(input string what);
    errors++;
    $error("tb_mc_replicator: cycle %0d: %s", cycle, what);
  endfunction

  function automatic void model_clear();
    decided.delete();
    side.delete();
    held_ids.delete();
    held_ready.delete();
    foreach (id_held[i]) id_held[i] = 1'b0;
    held_count = 0;
    resv_ids = 0;
    exp_open = NUM_REPLICAS;
    exp_available = NUM_PORTS;
    exp_idle = '1;
    stall_run = 0;
    last_was_final = 1'b0;
    last_ram_write = 1'b0;
  endfunction

  // A multicast descriptor has no reserved cells and its marks beside it, as admission
  // builds it
  function automatic desc_t random_desc(input bit mcast, input int unsigned count);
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
    if (replica.available !== REPLICA_COUNT_W'(exp_available)) begin
      fail($sformatf("available %0d, expected %0d", replica.available, exp_available));
    end
    if (port.repl_idle !== exp_idle) begin
      fail($sformatf("repl_idle %b, expected %b", port.repl_idle, exp_idle));
    end
    if (exp_available == 0) cov_avail_zero++;
    if (exp_available > 0 && exp_available < NUM_PORTS) cov_avail_part++;
  endfunction

  // RAM cases of this cycle, read from the side FIFO's own enables
  function automatic void note_ram();
    if (u_dut.ram_read === 1'b1 && u_dut.ram_write === 1'b1) cov_read_write++;
    if (u_dut.ram_read === 1'b1 && last_ram_write && u_dut.read_addr == last_write_addr) begin
      cov_read_after_write++;
    end
    last_ram_write  = (u_dut.ram_write === 1'b1);
    last_write_addr = u_dut.write_addr;
  endfunction

  // Link path of this cycle: pass-through, one replica or nothing
  function automatic void check_link();
    logic [NUM_PORTS-1:0] busy;
    logic in_unicast;
    logic in_mcast;

    in_unicast = adm_link.app_valid && adm_link.app_mask == '0;
    in_mcast = adm_link.app_valid && adm_link.app_mask != '0;

    busy = in_mcast ? adm_link.app_mask : '0;
    foreach (side[i]) busy |= side[i].left;
    exp_idle = ~busy;

    if (link.link_valid !== adm_link.link_valid) begin
      fail("link write not passed through");
    end else if (adm_link.link_valid &&
                 (link.link_cell !== adm_link.link_cell || link.link_next !== adm_link.link_next)) begin
      fail("link write fields changed");
    end

    if (in_unicast) begin
      unicasts++;
      if (side.size() != 0) unicast_over_pending++;
      if (link.app_valid !== 1'b1 || link.app_queue !== adm_link.app_queue ||
          link.app_node !== adm_link.app_node || link.app_desc !== adm_link.app_desc) begin
        fail("unicast append not passed through in its cycle");
      end
      stall_run = 0;
    end else if (link.app_valid === 1'b1) begin
      stall_run = 0;
      if (side.size() == 0) begin
        fail("replica appended with no packet waiting");
      end else begin
        port_t port_expect;
        logic [REPLICA_W-1:0] id;
        port_expect = '0;
        for (int p = NUM_PORTS - 1; p >= 0; p--) begin
          if (side[0].left[p]) port_expect = port_t'(p);
        end
        id = link.app_node[REPLICA_W-1:0];
        if (link.app_queue !== {port_expect, side[0].tc}) begin
          fail($sformatf(
               "replica to queue %0d, expected %0d", link.app_queue, {port_expect, side[0].tc}));
        end
        begin
          desc_t expect_desc;
          expect_desc = side[0].desc;
          expect_desc.ce = side[0].marks[port_expect];
          if (link.app_desc !== expect_desc) begin
            fail("replica descriptor differs from its packet's with the replica's mark");
          end
        end
        if (side[0].left == side[0].mask && side[0].marks != '0 && side[0].marks != side[0].mask)
        begin
          cov_mixed_marks++;
        end
        if (link.app_node !== node_t'(REPLICA_BASE + id)) begin
          fail($sformatf("replica node %h is not a replica id", link.app_node));
        end else if (id_held[id]) begin
          fail($sformatf("replica id %0d handed out twice", id));
        end
        if (side[0].left == side[0].mask && last_was_final && last_final_cycle == cycle - 1) begin
          cov_back_to_back++;
        end
        if (side[0].left == side[0].mask && empty_arrival_cycle == cycle - 1) begin
          cov_empty_arrival++;
        end
        id_held[id] = 1'b1;
        held_ids.push_back(int'(id));
        held_ready.push_back(cycle + RETURN_DELAY);
        held_count++;
        resv_ids--;
        replicas++;
        side[0].left[port_expect] = 1'b0;
        last_was_final = (side[0].left == '0);
        if (last_was_final) begin
          last_final_cycle = cycle;
          void'(side.pop_front());
        end
      end
    end else if (link.app_valid !== 1'b0) begin
      fail("app_valid unknown");
    end else if (side.size() != 0) begin
      stalls++;
      stall_run++;
      if (u_dut.id_valid !== 1'b0) begin
        fail("spare cycle left unused with a packet waiting and an id ready");
      end else if (stall_run > STALL_LIMIT) begin
        fail($sformatf("no replica appended for %0d spare cycles", stall_run));
      end
    end

    if (link.app_valid === 1'b1 && link.app_mask !== '0) begin
      fail("append toward the queue link manager with a port mask");
    end

    if (in_mcast) begin
      packet_t packet;
      packet.tc = adm_link.app_queue[CLASS_W-1:0];
      packet.mask = adm_link.app_mask;
      packet.left = adm_link.app_mask;
      packet.marks = adm_link.app_marks;
      packet.desc = adm_link.app_desc;
      packet.count = $countones(adm_link.app_mask);
      if (side.size() == 0) empty_arrival_cycle = cycle;
      side.push_back(packet);
      packets++;
      if (side.size() > max_side) max_side = side.size();
      if (side.size() >= DEEP_LEVEL) cov_deep++;
      if (side.size() + 8 >= SIDE_DEPTH) cov_nearly_full++;
    end
  endfunction

  // Reservations, cancels and returns of this cycle
  function automatic void take_events();
    if (replica.reserve_valid) begin
      resv_ids += replica.reserve_count;
    end
    if (replica.cancel_valid) begin
      resv_ids -= replica.cancel_count;
      cancels++;
      if (replica.reserve_valid) cov_reserve_cancel++;
      if (adm_link.app_valid && adm_link.app_mask != '0) cov_push_cancel++;
    end
    if (replica.return_valid) begin
      if (!id_held[replica.return_id]) fail("testbench returned an id it does not hold");
      id_held[replica.return_id] = 1'b0;
      held_count--;
      returns++;
    end
    exp_open = NUM_REPLICAS - held_count - resv_ids;
    exp_available = (exp_open > NUM_PORTS) ? NUM_PORTS : exp_open;
  endfunction

  // Inputs of the next cycle, as admission and the dequeue engine would drive them
  task automatic stimulate();
    logic app_valid;
    queue_t app_queue;
    node_t app_node;
    desc_t app_desc;
    logic [NUM_PORTS-1:0] app_mask;
    logic [NUM_PORTS-1:0] app_marks;
    logic reserve_valid;
    int unsigned reserve_count;
    logic cancel_valid;
    int unsigned cancel_count;
    logic return_valid;
    int unsigned return_id;

    app_valid = 1'b0;
    app_queue = '0;
    app_node = '0;
    app_desc = '0;
    app_mask = '0;
    app_marks = '0;
    reserve_valid = 1'b0;
    reserve_count = 0;
    cancel_valid = 1'b0;
    cancel_count = 0;
    return_valid = 1'b0;
    return_id = 0;

    // Decision, reserving only what the registered count allows
    if ($urandom_range(99) < mc_rate) begin
      packet_t packet;
      int unsigned count;
      count = $urandom_range(count_max, 2);
      // While running the ids out, never leave exactly one, which no packet can take
      if (exhaust && exp_open >= count && exp_open - count == 1) begin
        count = (count > 2) ? count - 1 : count + 1;
      end
      if (count > exp_available) begin
        drop_ids++;
      end else begin
        packet.count = count;
        packet.mask = random_mask(count);
        packet.left = packet.mask;
        packet.marks = packet.mask & NUM_PORTS'($urandom);
        packet.tc = CLASS_W'($urandom);
        packet.desc = random_desc(1'b1, count);
        packet.due = cycle + 1 + longint'($urandom_range(delay_max, 1));
        packet.cancel = $urandom_range(99) < cancel_rate;
        decided.push_back(packet);
        reserve_valid = 1'b1;
        reserve_count = count;
        cov_count[count]++;
      end
    end

    // Due packets in decision order, a cancel and an append in one cycle at most
    if (decided.size() != 0 && decided[0].due <= cycle + 1 && decided[0].cancel) begin
      cancel_valid = 1'b1;
      cancel_count = decided[0].count;
      void'(decided.pop_front());
    end
    if (decided.size() != 0 && decided[0].due <= cycle + 1 && !decided[0].cancel) begin
      app_valid = 1'b1;
      app_queue = {port_t'($urandom), decided[0].tc};
      app_node  = node_t'($urandom);
      app_desc  = decided[0].desc;
      app_mask  = decided[0].mask;
      app_marks = decided[0].marks;
      void'(decided.pop_front());
    end

    if (!app_valid && $urandom_range(99) < uc_rate) begin
      app_valid = 1'b1;
      app_queue = queue_t'($urandom);
      app_desc  = random_desc(1'b0, 1);
      app_node  = {1'b0, app_desc.head};
    end

    // Ids back in random order, each some cycles after its append
    if (held_ids.size() != 0 && $urandom_range(99) < ret_rate) begin
      int unsigned index;
      index = $urandom_range(held_ids.size() - 1, 0);
      if (held_ready[index] <= cycle) begin
        return_valid = 1'b1;
        return_id = held_ids[index];
        held_ids.delete(index);
        held_ready.delete(index);
      end
    end

    adm_link.link_valid <= $urandom_range(99) < link_rate;
    adm_link.link_cell <= cell_t'($urandom);
    adm_link.link_next <= cell_t'($urandom);
    adm_link.app_valid <= app_valid;
    adm_link.app_queue <= app_queue;
    adm_link.app_node <= app_node;
    adm_link.app_desc <= app_desc;
    adm_link.app_mask <= app_mask;
    adm_link.app_marks <= app_marks;
    replica.reserve_valid <= reserve_valid;
    replica.reserve_count <= REPLICA_COUNT_W'(reserve_count);
    replica.cancel_valid <= cancel_valid;
    replica.cancel_count <= REPLICA_COUNT_W'(cancel_count);
    replica.return_valid <= return_valid;
    replica.return_id <= REPLICA_W'(return_id);
  endtask

  task automatic drive_idle();
    adm_link.link_valid <= 1'b0;
    adm_link.link_cell <= '0;
    adm_link.link_next <= '0;
    adm_link.app_valid <= 1'b0;
    adm_link.app_queue <= '0;
    adm_link.app_node <= '0;
    adm_link.app_desc <= '0;
    adm_link.app_mask <= '0;
    adm_link.app_marks <= '0;
    replica.reserve_valid <= 1'b0;
    replica.reserve_count <= '0;
    replica.cancel_valid <= 1'b0;
    replica.cancel_count <= '0;
    replica.return_valid <= 1'b0;
    replica.return_id <= '0;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      if (side.size() != 0) cov_reset_busy++;
      if (side.size() >= DEEP_LEVEL && u_dut.ram_count != '0) cov_reset_deep++;
      model_clear();
      drive_idle();
    end else begin
      check_registered();
      note_ram();
      check_link();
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
    while (side.size() < depth) begin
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
    while (decided.size() != 0 || side.size() != 0 || held_count != 0 || held_ids.size() != 0) begin
      @(negedge clk);
      if (cycle - start > PHASE_LIMIT) begin
        fail("drain did not finish");
        return;
      end
    end
    run(4);
  endtask

  function automatic void check_empty(input string when);
    if (replica.available !== REPLICA_COUNT_W'(NUM_PORTS) || port.repl_idle !== '1) begin
      fail($sformatf("%s: available %0d, idle %b", when, replica.available, port.repl_idle));
    end
    if (u_dut.id_free_count !== ID_COUNT_W'(NUM_REPLICAS)) begin
      fail($sformatf("%s: %0d ids free of %0d", when, u_dut.id_free_count, NUM_REPLICAS));
    end
  endfunction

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

    $display("tb_mc_replicator: %0d cycles, %0d unicast (%0d ahead of waiting replicas)", cycle,
             unicasts, unicast_over_pending);
    $display("tb_mc_replicator: %0d packets, %0d replicas, %0d cancels, %0d returns", packets,
             replicas, cancels, returns);
    $display("tb_mc_replicator: side FIFO up to %0d of %0d packets, %0d drops for ids, %0d stalls",
             max_side, SIDE_DEPTH, drop_ids, stalls);
    $display("tb_mc_replicator: %0d back-to-back packets, %0d arrivals into an empty FIFO",
             cov_back_to_back, cov_empty_arrival);
    $display("tb_mc_replicator: RAM read and write in one cycle %0d, read after write %0d",
             cov_read_write, cov_read_after_write);
    $display("tb_mc_replicator: %0d packets with marked and unmarked replicas", cov_mixed_marks);
    if (errors != 0) begin
      $fatal(1, "tb_mc_replicator: FAIL, %0d mismatches", errors);
    end
    $display("tb_mc_replicator: PASS");
    $finish;
  end

endmodule
