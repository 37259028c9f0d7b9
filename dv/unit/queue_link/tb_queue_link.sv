// Queue link manager against a reference of 64 FIFO queues and the cell chains
module tb_queue_link;
  import ltm_pkg::*;
  import tb_queue_link_pkg::*;

  localparam int unsigned CELL_POOL = 1024;
  localparam int unsigned REPLICA_POOL = 64;
  localparam int unsigned DRAIN_LIMIT = 20000;

  typedef struct packed {
    node_t node;
    cell_t head;
    logic [PKT_CELLS_W-1:0] cells;
  } walk_t;

  typedef enum int unsigned {
    TRAFFIC_UNIFORM,
    TRAFFIC_WIDE,
    TRAFFIC_HOT
  } traffic_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  ltm_link_if link[LANES] ();
  ltm_queue_if queue ();
  ltm_cell_link_if cell_link ();
  ltm_port_if port ();
  ltm_cfg_if cfg ();
  ltm_age_if age ();

  ltm_queue_link u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .link     (link),
      .queue    (queue.qlink),
      .cell_link(cell_link.qlink),
      .port     (port.qlink),
      .age      (age.qlink),
      .cfg      (cfg.qlink)
  );

  // Reference queues and cell links, and the queue depth at each queue's last pop
  queue_link_model model = new("tb_queue_link");
  int unsigned avail_at_pop[NUM_QUEUES];

  // Cells, replica ids and chains
  id_pool #(cell_t) free_cells = new();
  id_pool #(replica_t) free_replicas = new();
  cell_t cell_cooling[$];
  longint cell_ready[$];
  int unsigned head_cells[cell_t];
  int unsigned head_refs[cell_t];

  // Walker over popped packets, one cell-link read per cycle
  walk_t walks[$];
  bit walk_busy = 1'b0;
  walk_t walk_now;
  cell_t walk_cell;
  int unsigned walk_left = 0;

  // Ingress generator, one beat per cycle, replicas appended one per cycle
  bit gen_active = 1'b0;
  cell_t gen_cells[$];
  queue_t gen_queues[$];
  node_t gen_nodes[$];
  desc_t gen_desc;
  int unsigned gen_beat;
  int unsigned gen_sent;

  // Traffic settings
  bit directed = 1'b1;
  int unsigned app_rate = 0;
  int unsigned pop_rate = 0;
  int unsigned mcast_rate = 0;
  int unsigned long_rate = 0;
  int unsigned read_rate = 0;
  traffic_e traffic = TRAFFIC_UNIFORM;
  queue_t hot[4];

  // Inputs of the cycle before
  bit staged;
  queue_t staged_queue;
  bit prev_link_valid;
  cell_t prev_link_cell;
  bit hold_reset = 1'b1;

  // Requests of directed cycles
  bit req_app;
  queue_t req_app_queue;
  bit req_pop;
  queue_t req_pop_queue;
  bit req_link;
  cell_t req_link_cell;
  cell_t req_link_next;
  bit req_read;
  cell_t req_read_cell;

  // Cases seen, each must come up at least once
  int unsigned cov_same[4];
  int unsigned cov_refill_meets_pop = 0;
  int unsigned cov_refill_meets_app = 0;
  int unsigned cov_forward_new = 0;
  int unsigned cov_forward_old = 0;
  int unsigned cov_mcast = 0;
  int unsigned cov_long = 0;
  longint cov_full_rate = 0;
  int unsigned cov_reset_access = 0;
  int unsigned max_depth = 0;
  longint pops = 0;
  longint appends = 0;
  longint reads = 0;

  function automatic void fail(input string what);
    model.fail(what);
  endfunction

  // Pools

  function automatic void pools_reset();
    cell_cooling.delete();
    cell_ready.delete();
    free_cells.fill(CELL_POOL, NUM_CELLS);
    free_replicas.fill(REPLICA_POOL, NUM_REPLICAS);
  endfunction

  function automatic void cell_give(input cell_t cell_id);
    cell_cooling.push_back(cell_id);
    cell_ready.push_back(model.cycle + longint'($urandom_range(3, 0)));
  endfunction

  function automatic void cooling_step();
    while (cell_cooling.size() > 0 && cell_ready[0] <= model.cycle) begin
      free_cells.give(cell_cooling.pop_front());
      void'(cell_ready.pop_front());
    end
  endfunction

  function automatic node_t unicast_node(input cell_t cell_id);
    return node_t'(cell_id);
  endfunction

  function automatic node_t replica_node(input replica_t replica);
    return node_t'(REPLICA_BASE + replica);
  endfunction

  // Every cell link of this build sits in lane 0's RAM
  function automatic link_key_t key_of(input cell_t cell_id);
    return '{lane: '0, cell_id: cell_id};
  endfunction

  function automatic cell_t next_of(input cell_t cell_id);
    return model.next_of[0][key_of(cell_id)];
  endfunction

  // Whole model back to its reset state

  function automatic void model_reset();
    model.reset();
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      avail_at_pop[q] = 0;
    end
    head_cells.delete();
    head_refs.delete();
    walks.delete();
    walk_busy  = 1'b0;
    walk_left  = 0;
    gen_active = 1'b0;
    pools_reset();
  endfunction

  // Port actions, each updating the reference as the port is driven

  function automatic void do_append(input queue_t q, input packet_t packet);
    link[0].app_valid = 1'b1;
    link[0].app_queue = q;
    link[0].app_node  = packet.node;
    link[0].app_desc  = packet.desc;
    model.append(0, q, packet);
    appends++;
    if (model.avail[q] > 0 && model.last_pop[q] == model.cycle - 1 && avail_at_pop[q] >= 3) begin
      cov_refill_meets_app++;
    end
  endfunction

  function automatic void do_pop(input queue_t q, input tier_e tier);
    packet_t packet;
    if (!model.can_pop(q)) begin
      fail($sformatf("testbench broke the pop rules on queue %0d", q));
      return;
    end
    if (model.last_pop[q] == model.cycle - 2 && avail_at_pop[q] >= 3) begin
      cov_refill_meets_pop++;
    end
    queue.pop_valid = 1'b1;
    queue.pop_queue = q;
    queue.pop_tier = tier;
    avail_at_pop[q] = model.avail[q];
    packet = model.pop(q, tier);
    walks.push_back('{node: packet.node, head: packet.desc.head,
                    cells: PKT_CELLS_W'(head_cells[packet.desc.head])});
    pops++;
  endfunction

  function automatic void do_link(input cell_t cell_id, input cell_t next);
    link[0].link_valid = 1'b1;
    link[0].link_cell  = cell_id;
    link[0].link_next  = next;
    model.link(key_of(cell_id), next, '1);
  endfunction

  function automatic void do_read(input cell_t cell_id);
    if (!model.holds(0, key_of(cell_id))) begin
      fail($sformatf("testbench read cell %0d that holds no link", cell_id));
      return;
    end
    if (link[0].link_valid && link[0].link_cell == cell_id) begin
      cov_forward_new++;
    end
    if (prev_link_valid && prev_link_cell == cell_id) begin
      cov_forward_old++;
    end
    cell_link.rd_valid = 1'b1;
    cell_link.rd_cell = cell_id;
    model.read(0, key_of(cell_id));
    reads++;
  endfunction

  // Packets leave the model once every replica has been walked

  function automatic void walk_finished(input walk_t walk);
    cell_t cell_id;
    cell_t next;
    if (walk.node[NODE_W-1]) begin
      free_replicas.give(walk.node[REPLICA_W-1:0]);
    end
    head_refs[walk.head]--;
    if (head_refs[walk.head] == 0) begin
      cell_id = walk.head;
      for (int unsigned index = 0; index < walk.cells; index++) begin
        next = model.holds(0, key_of(cell_id)) ? next_of(cell_id) : cell_id;
        if (index + 1 < walk.cells) begin
          model.next_of[0].delete(key_of(cell_id));
        end
        cell_give(cell_id);
        cell_id = next;
      end
      head_cells.delete(walk.head);
      head_refs.delete(walk.head);
    end
  endfunction

  function automatic void walker_step(input bit port_free);
    if (!walk_busy && walks.size() > 0) begin
      walk_now  = walks.pop_front();
      walk_busy = 1'b1;
      walk_cell = walk_now.head;
      walk_left = int'(walk_now.cells) - 1;
      if (walk_now.cells > 1) begin
        cov_long++;
      end
    end
    if (walk_busy && walk_left == 0) begin
      walk_busy = 1'b0;
      walk_finished(walk_now);
      return;
    end
    if (walk_busy && port_free) begin
      do_read(walk_cell);
      walk_cell = next_of(walk_cell);
      walk_left--;
      if (walk_left == 0) begin
        walk_busy = 1'b0;
        walk_finished(walk_now);
      end
    end
  endfunction

  // Ingress generator

  function automatic queue_t pick_queue();
    case (traffic)
      TRAFFIC_HOT: return hot[$urandom_range(1, 0)];
      TRAFFIC_WIDE: return hot[$urandom_range(3, 0)] + queue_t'($urandom_range(3, 0) * 16);
      default: return queue_t'($urandom_range(NUM_QUEUES - 1, 0));
    endcase
  endfunction

  function automatic bit start_packet();
    int unsigned cells;
    int unsigned copies;
    queue_t q;
    bit used[queue_t];
    cells = 1;
    if ($urandom_range(99, 0) < long_rate) begin
      cells = ($urandom_range(3, 0) == 0) ? $urandom_range(MAX_PKT_CELLS, 2) : $urandom_range(4, 2);
    end
    copies = 1;
    if ($urandom_range(99, 0) < mcast_rate) begin
      copies = $urandom_range(4, 2);
    end
    if (free_cells.size() < cells || (copies > 1 && free_replicas.size() < copies)) begin
      return 1'b0;
    end
    gen_cells.delete();
    gen_queues.delete();
    gen_nodes.delete();
    for (int unsigned index = 0; index < cells; index++) begin
      gen_cells.push_back(free_cells.take());
    end
    while (gen_queues.size() < copies) begin
      q = (copies > 1) ? queue_t'($urandom_range(NUM_QUEUES - 1, 0)) : pick_queue();
      if (!used.exists(q)) begin
        used[q] = 1'b1;
        gen_queues.push_back(q);
        gen_nodes.push_back(copies > 1 ? replica_node(free_replicas.take()) :
                                         unicast_node(gen_cells[0]));
      end
    end
    gen_desc.head = gen_cells[0];
    gen_desc.len = LEN_W'((cells - 1) * CELL_BYTES + $urandom_range(CELL_BYTES, 1));
    gen_desc.src_port = PORT_W'($urandom);
    gen_desc.pri = PRI_W'($urandom);
    gen_desc.mcast = copies > 1;
    gen_desc.rcount_m1 = RCOUNT_W'(copies - 1);
    gen_desc.resv_cells = PKT_CELLS_W'($urandom_range(cells, 0));
    gen_desc.ce = 1'($urandom);
    gen_desc.timestamp = TS_W'($urandom);
    head_cells[gen_cells[0]] = cells;
    head_refs[gen_cells[0]] = copies;
    if (copies > 1) begin
      cov_mcast++;
    end
    gen_beat   = 0;
    gen_sent   = 0;
    gen_active = 1'b1;
    return 1'b1;
  endfunction

  function automatic void ingress_step();
    packet_t packet;
    if (!gen_active && $urandom_range(99, 0) < app_rate) begin
      void'(start_packet());
    end
    if (!gen_active) begin
      return;
    end
    if (gen_beat < gen_cells.size()) begin
      if (gen_beat > 0) begin
        do_link(gen_cells[gen_beat-1], gen_cells[gen_beat]);
      end
      gen_beat++;
      if (gen_beat < gen_cells.size()) begin
        return;
      end
    end
    packet.node = gen_nodes[gen_sent];
    packet.desc = gen_desc;
    packet.lane = '0;
    do_append(gen_queues[gen_sent], packet);
    gen_sent++;
    if (gen_sent == gen_queues.size()) begin
      gen_active = 1'b0;
    end
  endfunction

  // Single-cell unicast packet for directed cycles
  function automatic packet_t single_packet();
    packet_t packet;
    cell_t   cell_id;
    cell_id = free_cells.take();
    packet.node = unicast_node(cell_id);
    packet.lane = '0;
    packet.desc.head = cell_id;
    packet.desc.len = LEN_W'($urandom_range(CELL_BYTES, 1));
    packet.desc.src_port = PORT_W'($urandom);
    packet.desc.pri = PRI_W'($urandom);
    packet.desc.mcast = 1'b0;
    packet.desc.rcount_m1 = '0;
    packet.desc.resv_cells = PKT_CELLS_W'($urandom_range(1, 0));
    packet.desc.ce = 1'($urandom);
    packet.desc.timestamp = TS_W'($urandom);
    head_cells[cell_id] = 1;
    head_refs[cell_id] = 1;
    return packet;
  endfunction

  function automatic void pop_step();
    queue_t candidates[$];
    if ($urandom_range(99, 0) >= pop_rate) begin
      return;
    end
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      if (model.can_pop(queue_t'(q))) begin
        candidates.push_back(queue_t'(q));
      end
    end
    if (candidates.size() > 0) begin
      do_pop(candidates[$urandom_range(candidates.size()-1, 0)], tier_e'($urandom_range(3, 0)));
    end
  endfunction

  function automatic void read_step();
    cell_t cell_id;
    if (cell_link.rd_valid || walk_busy || walks.size() > 0 || model.recent.size() == 0) begin
      return;
    end
    if ($urandom_range(99, 0) >= read_rate) begin
      return;
    end
    // Mostly the cell linked this cycle or the one before
    if (link[0].link_valid && $urandom_range(1, 0) == 1) begin
      cell_id = link[0].link_cell;
    end else begin
      cell_id = model.recent[$urandom_range(model.recent.size()-1, 0)].cell_id;
    end
    if (model.holds(0, key_of(cell_id))) begin
      do_read(cell_id);
    end
  endfunction

  // Outputs of the cycle against what the last cycle's inputs promised

  function automatic void check_outputs();
    model.check_done(0, queue.done_valid, queue.done_queue, queue.done_node, queue.done_desc,
                     queue.done_tier, queue.done_lane);
    model.check_reports(0, queue.app_valid, queue.app_queue);
    model.check_read(0, cell_link.rd_next);
    model.check_stat(0, cfg.stat_q_packets, rst_n);
  endfunction

  function automatic void check_empty();
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      if (model.avail[q] > max_depth) begin
        max_depth = model.avail[q];
      end
    end
    model.check_empty(0, queue.empty, port.queues_empty);
  endfunction

  // One clock cycle: check this cycle's outputs, then drive its inputs

  task automatic tick();
    queue_t stat_queue;
    int unsigned ahead;
    @(negedge clk);
    model.cycle++;
    check_outputs();
    if (rst_n) begin
      model.check_heads(0, age.head_ok, age.head_ts);
    end
    staged = model.exp_report[0];
    staged_queue = model.exp_report_queue[0];
    prev_link_valid = link[0].link_valid;
    prev_link_cell = link[0].link_cell;
    model.take_reports();
    check_empty();
    cooling_step();

    link[0].link_valid = 1'b0;
    link[0].link_cell = 'x;
    link[0].link_next = 'x;
    link[0].app_valid = 1'b0;
    link[0].app_queue = 'x;
    link[0].app_node = 'x;
    link[0].app_desc = 'x;
    queue.pop_valid = 1'b0;
    queue.pop_queue = 'x;
    queue.pop_tier = TIER_STRICT;
    cell_link.rd_valid = 1'b0;
    cell_link.rd_cell = 'x;
    cell_link.rd_lane = '0;
    model.clear();

    if (hold_reset) begin
      rst_n = 1'b0;
      model_reset();
    end else begin
      rst_n = 1'b1;
      if (directed) begin
        if (req_link) begin
          do_link(req_link_cell, req_link_next);
        end
        if (req_app) begin
          do_append(req_app_queue, single_packet());
        end
        if (req_pop) begin
          do_pop(req_pop_queue, tier_e'($urandom_range(3, 0)));
        end
        if (req_read) begin
          do_read(req_read_cell);
        end
        walker_step(!req_read);
      end else begin
        ingress_step();
        pop_step();
        walker_step(1'b1);
        read_step();
      end
    end

    if (link[0].app_valid && queue.pop_valid) begin
      cov_full_rate++;
    end
    if (queue.pop_valid && staged && staged_queue == queue.pop_queue) begin
      ahead = avail_at_pop[staged_queue] - 1;
      cov_same[(ahead>3)?3 : ahead]++;
    end

    stat_queue = queue_t'($urandom_range(NUM_QUEUES - 1, 0));
    cfg.stat_queue = stat_queue;
    model.stat(0, stat_queue);

    req_app  = 1'b0;
    req_pop  = 1'b0;
    req_link = 1'b0;
    req_read = 1'b0;
  endtask

  // Directed building blocks

  task automatic idle(input int unsigned cycles);
    repeat (cycles) tick();
  endtask

  task automatic append(input queue_t q);
    req_app = 1'b1;
    req_app_queue = q;
    tick();
  endtask

  task automatic pop(input queue_t q);
    if (!model.pop_ready(q)) begin
      fail($sformatf("directed pop of queue %0d breaks the pop rules", q));
    end
    req_pop = 1'b1;
    req_pop_queue = q;
    tick();
  endtask

  task automatic append_and_pop(input queue_t append_queue, input queue_t pop_queue);
    req_app = 1'b1;
    req_app_queue = append_queue;
    pop(pop_queue);
  endtask

  task automatic drain(input queue_t q);
    int unsigned guard = 0;
    while (model.fifo[q].size() > 0 && guard < DRAIN_LIMIT) begin
      if (model.pop_ready(q)) begin
        req_pop = 1'b1;
        req_pop_queue = q;
      end
      tick();
      guard++;
    end
    if (model.fifo[q].size() > 0) begin
      fail($sformatf("queue %0d did not drain", q));
    end
  endtask

  task automatic fill(input queue_t q, input int unsigned packets);
    drain(q);
    idle(2);
    repeat (packets) append(q);
    idle(3);
  endtask

  // Append staged in the cycle its pop comes, with 0 to 4 packets ahead.
  // With no gap the packets ahead are still arriving from the RAM side.
  task automatic same_cycle_case(input queue_t q, input int unsigned ahead, input int unsigned gap);
    drain(q);
    idle(2);
    repeat (ahead) append(q);
    idle(gap);
    append(q);
    pop(q);
    idle(1);
    drain(q);
  endtask

  // Append and pop in turn, every pop takes the packet reported that cycle
  task automatic pop_after_append(input queue_t q);
    drain(q);
    idle(2);
    repeat (8) begin
      append(q);
      pop(q);
    end
    drain(q);
  endtask

  // Pop the head, then pop the second while its successor is staged
  task automatic second_while_successor(input queue_t q, input int unsigned depth);
    fill(q, depth);
    pop(q);
    append(q);
    pop(q);
    idle(2);
    drain(q);
  endtask

  // Pops two cycles apart meet their refills while appends come every cycle
  task automatic refill_stress(input queue_t q);
    fill(q, 6);
    repeat (40) begin
      req_app = 1'b1;
      req_app_queue = q;
      if (model.pop_ready(q)) begin
        req_pop = 1'b1;
        req_pop_queue = q;
      end
      tick();
    end
    drain(q);
  endtask

  // Counterexample of the model with direct writes decided before the pop:
  // the link of the second is read and written in one cycle
  task automatic model_case_link_collision(input queue_t q);
    drain(q);
    idle(2);
    append(q);
    append(q);
    append(q);
    pop(q);
    idle(2);
    drain(q);
  endtask

  // Counterexample of the model without the refill bypass: the refill of a
  // four-packet queue lands in the cycle of the next pop
  task automatic model_case_refill_meets_pop(input queue_t q, input queue_t other);
    drain(q);
    drain(other);
    idle(2);
    append(q);
    append(other);
    append(q);
    append(q);
    append(q);
    idle(1);
    pop(q);
    idle(1);
    pop(q);
    idle(2);
    drain(q);
    drain(other);
  endtask

  // Counterexample of the model without the hand-out of a staged append:
  // append and pop of an empty queue in one cycle
  task automatic model_case_empty_queue(input queue_t q);
    drain(q);
    idle(2);
    append(q);
    pop(q);
    idle(2);
  endtask

  // Cell-link reads against writes of the same cycle and of the cycle before
  task automatic forwarding_cases();
    cell_t cell_x;
    cell_t cell_y;
    cell_t next[4];
    cell_x = free_cells.take();
    cell_y = free_cells.take();
    for (int unsigned index = 0; index < 4; index++) begin
      next[index] = cell_t'($urandom);
    end

    req_link = 1'b1;
    req_link_cell = cell_x;
    req_link_next = next[0];
    req_read = 1'b1;
    req_read_cell = cell_x;
    tick();
    req_read = 1'b1;
    req_read_cell = cell_x;
    tick();
    req_read = 1'b1;
    req_read_cell = cell_x;
    tick();

    req_link = 1'b1;
    req_link_cell = cell_x;
    req_link_next = next[1];
    tick();
    req_link = 1'b1;
    req_link_cell = cell_x;
    req_link_next = next[2];
    req_read = 1'b1;
    req_read_cell = cell_x;
    tick();
    req_read = 1'b1;
    req_read_cell = cell_x;
    tick();

    req_link = 1'b1;
    req_link_cell = cell_y;
    req_link_next = next[3];
    req_read = 1'b1;
    req_read_cell = cell_x;
    tick();
    req_read = 1'b1;
    req_read_cell = cell_y;
    tick();
    idle(1);

    model.next_of[0].delete(key_of(cell_x));
    model.next_of[0].delete(key_of(cell_y));
    cell_give(cell_x);
    cell_give(cell_y);
  endtask

  // Reset in mid-traffic, then every port used in the first cycle after it
  task automatic reset_case();
    cell_t  cell_id;
    queue_t q;
    hold_reset = 1'b1;
    idle(3);
    hold_reset = 1'b0;
    directed = 1'b1;
    cell_id = free_cells.take();
    q = queue_t'($urandom_range(NUM_QUEUES - 1, 0));
    req_link = 1'b1;
    req_link_cell = cell_id;
    req_link_next = cell_t'($urandom);
    req_read = 1'b1;
    req_read_cell = cell_id;
    append(q);
    cov_reset_access++;
    pop(q);
    idle(2);
    model.next_of[0].delete(key_of(cell_id));
    cell_give(cell_id);
  endtask

  // Random traffic

  task automatic random_phase(input int unsigned cycles, input int unsigned app,
                              input int unsigned pops_in, input int unsigned mcast,
                              input int unsigned long_in, input int unsigned read,
                              input traffic_e kind);
    directed = 1'b0;
    app_rate = app;
    pop_rate = pops_in;
    mcast_rate = mcast;
    long_rate = long_in;
    read_rate = read;
    traffic = kind;
    idle(cycles);
  endtask

  task automatic drain_all();
    int unsigned guard = 0;
    bit busy;
    directed  = 1'b0;
    app_rate  = 0;
    pop_rate  = 100;
    read_rate = 0;
    do begin
      tick();
      guard++;
      busy = gen_active || walk_busy || walks.size() > 0 || model.busy();
    end while (busy && guard < DRAIN_LIMIT);
    if (busy) begin
      fail("traffic did not drain");
    end
    directed = 1'b1;
    idle(8);
  endtask

  task automatic one_lane_test();
    longint full_start;
    longint full_before;
    model_reset();
    hot[0] = queue_t'($urandom_range(15, 0));
    hot[1] = hot[0] ^ queue_t'(1);
    hot[2] = queue_t'($urandom_range(15, 0));
    hot[3] = hot[2] ^ queue_t'(8);
    idle(4);
    hold_reset = 1'b0;

    // Directed cases
    for (int unsigned ahead = 0; ahead <= 4; ahead++) begin
      same_cycle_case(hot[0], ahead, 0);
      same_cycle_case(hot[1], ahead, 3);
    end
    pop_after_append(hot[0]);
    for (int unsigned depth = 2; depth <= 5; depth++) begin
      second_while_successor(hot[2], depth);
    end
    refill_stress(hot[3]);
    model_case_link_collision(hot[0]);
    model_case_refill_meets_pop(hot[1], hot[0]);
    model_case_empty_queue(hot[2]);
    forwarding_cases();
    drain_all();

    // Random traffic over all queues, with chains and replicas
    random_phase(6000, 80, 80, 10, 25, 50, TRAFFIC_UNIFORM);

    // One append and one pop every cycle over a backlog on 16 queues
    random_phase(300, 100, 0, 0, 0, 0, TRAFFIC_WIDE);
    full_before = cov_full_rate;
    full_start  = model.cycle;
    random_phase(8000, 100, 100, 0, 0, 0, TRAFFIC_WIDE);
    if (cov_full_rate - full_before < (model.cycle - full_start) * 99 / 100) begin
      fail($sformatf(
           "only %0d of %0d cycles carried an append and a pop",
           cov_full_rate - full_before,
           model.cycle - full_start
           ));
    end
    drain_all();

    // Two deep queues, then pops of each every other cycle
    random_phase(2500, 100, 30, 0, 10, 0, TRAFFIC_HOT);
    random_phase(2000, 100, 100, 0, 10, 0, TRAFFIC_HOT);
    drain_all();

    // Reset under traffic
    random_phase(1500, 80, 80, 10, 25, 50, TRAFFIC_UNIFORM);
    reset_case();
    random_phase(1500, 80, 80, 10, 25, 50, TRAFFIC_UNIFORM);
    drain_all();

    // Everything left the model and every case came up
    if (free_cells.size() + cell_cooling.size() != CELL_POOL) begin
      fail($sformatf(
           "%0d cells of %0d came back", free_cells.size() + cell_cooling.size(), CELL_POOL));
    end
    if (free_replicas.size() != REPLICA_POOL) begin
      fail($sformatf("%0d replica ids of %0d came back", free_replicas.size(), REPLICA_POOL));
    end
    for (int unsigned k = 0; k < 4; k++) begin
      model.require(cov_same[k] > 0, $sformatf("append staged with a pop, %0d packets ahead", k));
    end
    model.require(cov_refill_meets_pop > 0, "refill meets the next pop");
    model.require(cov_refill_meets_app > 0, "refill in flight meets an append");
    model.require(cov_forward_new > 0, "cell-link read of a write in the same cycle");
    model.require(cov_forward_old > 0, "cell-link read of a write one cycle before");
    model.require(cov_mcast > 0, "replicas");
    model.require(cov_long > 0, "multi-cell chains");
    model.require(cov_reset_access > 0, "access right after reset");
    model.require(max_depth >= 200, "deep queue");

    if (model.errors != 0) begin
      $fatal(1, "tb_queue_link: FAIL, %0d mismatches", model.errors);
    end
    $display("tb_queue_link: PASS (%0d cycles, %0d appends, %0d pops, %0d cell-link reads, %s)",
             model.cycle, appends, pops, reads,
             $sformatf("depth %0d, %0d output checks", max_depth, model.checks));
    $finish;
  endtask

  // The two-lane build runs its own cases on both halves
  if (LANES > 1) begin : g_two_lane
    tb_queue_link_lanes u_lanes ();
  end else begin : g_one_lane
    initial begin
      one_lane_test();
    end
  end

endmodule
