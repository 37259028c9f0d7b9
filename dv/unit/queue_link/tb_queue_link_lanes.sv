// Two-lane cases of the queue link manager: both halves against FIFO queues in append order
module tb_queue_link_lanes;
  import ltm_pkg::*;
  import tb_queue_link_pkg::*;

  localparam int unsigned NODE_POOL = 1024;
  localparam int unsigned STAMP_SPAN = 2 ** (NODE_W + 1);
  localparam int unsigned DRAIN_LIMIT = 20000;
  // Packets of the lead run and of the run after each stamp wrap
  localparam int unsigned WRAP_RUN = 512;
  // Wraps of the stamp wrap case: as many as 32,768 appends hold, at least one
  localparam int unsigned WRAP_BUDGET = 32768;
  localparam int unsigned WRAP_CROSSINGS = STAMP_SPAN < WRAP_BUDGET ? WRAP_BUDGET / STAMP_SPAN : 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  ltm_link_if link[LANES] ();
  ltm_queue_if queue[HALVES] ();
  ltm_cell_link_if cell_link[HALVES] ();
  ltm_port_if port[HALVES] ();
  ltm_cfg_if cfg[HALVES] ();
  ltm_age_if age[HALVES] ();

  // Inputs, per lane and per half
  logic   [ LANES-1:0]                 app_valid;
  queue_t                              app_queue    [ LANES];
  node_t                               app_node     [ LANES];
  desc_t                               app_desc     [ LANES];
  logic   [ LANES-1:0]                 link_valid;
  cell_t                               link_cell    [ LANES];
  cell_t                               link_next    [ LANES];
  logic   [ LANES-1:0][    HALVES-1:0] link_halves;
  logic   [HALVES-1:0]                 pop_valid;
  queue_t                              pop_queue    [HALVES];
  tier_e                               pop_tier     [HALVES];
  logic   [HALVES-1:0]                 rd_valid;
  cell_t                               rd_cell      [HALVES];
  lane_t                               rd_lane      [HALVES];
  queue_t                              stat_queue   [HALVES];

  // Outputs of each half
  logic   [HALVES-1:0]                 done_valid;
  queue_t                              done_queue   [HALVES];
  node_t                               done_node    [HALVES];
  desc_t                               done_desc    [HALVES];
  tier_e                               done_tier    [HALVES];
  lane_t                               done_lane    [HALVES];
  logic   [HALVES-1:0][     LANES-1:0] report_valid;
  queue_t [     LANES-1:0]             report_queue [HALVES];
  logic   [HALVES-1:0][NUM_QUEUES-1:0] empty;
  logic   [HALVES-1:0][ NUM_PORTS-1:0] queues_empty;
  logic   [HALVES-1:0][NUM_QUEUES-1:0] head_ok;
  logic   [  TS_W-1:0]                 head_ts      [HALVES] [NUM_QUEUES];
  cell_t                               rd_next      [HALVES];
  occ_t                                stat_packets [HALVES];

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign link[l].app_valid   = app_valid[l];
    assign link[l].app_queue   = app_queue[l];
    assign link[l].app_node    = app_node[l];
    assign link[l].app_desc    = app_desc[l];
    assign link[l].app_mask    = '0;
    assign link[l].app_marks   = '0;
    assign link[l].link_valid  = link_valid[l];
    assign link[l].link_cell   = link_cell[l];
    assign link[l].link_next   = link_next[l];
    assign link[l].link_halves = link_halves[l];
  end

  for (genvar h = 0; h < HALVES; h++) begin : g_half
    ltm_queue_link #(
        .HALF(h)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .link     (link),
        .queue    (queue[h]),
        .cell_link(cell_link[h]),
        .port     (port[h]),
        .age      (age[h]),
        .cfg      (cfg[h])
    );

    assign queue[h].pop_valid = pop_valid[h];
    assign queue[h].pop_queue = pop_queue[h];
    assign queue[h].pop_tier = pop_tier[h];
    assign cell_link[h].rd_valid = rd_valid[h];
    assign cell_link[h].rd_cell = rd_cell[h];
    assign cell_link[h].rd_lane = rd_lane[h];
    assign cfg[h].stat_queue = stat_queue[h];

    assign done_valid[h] = queue[h].done_valid;
    assign done_queue[h] = queue[h].done_queue;
    assign done_node[h] = queue[h].done_node;
    assign done_desc[h] = queue[h].done_desc;
    assign done_tier[h] = queue[h].done_tier;
    assign done_lane[h] = queue[h].done_lane;
    assign empty[h] = queue[h].empty;
    assign queues_empty[h] = port[h].queues_empty;
    assign head_ok[h] = age[h].head_ok;
    assign rd_next[h] = cell_link[h].rd_next;
    assign stat_packets[h] = cfg[h].stat_q_packets;

    for (genvar l = 0; l < LANES; l++) begin : g_report
      assign report_valid[h][l] = queue[h].app_valid[l];
      assign report_queue[h][l] = queue[h].app_queue[l];
    end

    for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_head
      assign head_ts[h][q] = age[h].head_ts[q];
    end
  end

  // Reference queues and cell links, and the node ids free for appends
  queue_link_model model = new("tb_queue_link_lanes");
  id_pool #(node_t) free_nodes = new();

  // Requests of directed cycles
  bit          req_app                [     LANES];
  queue_t      req_app_queue          [     LANES];
  bit          req_pop                [    HALVES];
  queue_t      req_pop_queue          [    HALVES];

  // Random traffic
  bit          directed = 1'b1;
  int unsigned app_rate = 0;
  int unsigned pop_rate = 0;
  int unsigned link_rate = 0;
  int unsigned read_rate = 0;
  queue_t      hot                    [         4];
  bit          hot_only = 1'b0;

  // Cases seen
  longint      appends = 0;
  longint      pops = 0;
  longint      reads = 0;
  int unsigned cov_pair = 0;
  int unsigned cov_pair_pop_one = 0;
  int unsigned cov_pair_pop_empty = 0;
  int unsigned cov_lane1_first = 0;
  int unsigned cov_both_halves = 0;
  int unsigned cov_one_half = 0;
  longint      stamp_appends = 0;

  // Stamps as appends counted per queue, each queued node's append number and cycle
  longint      queue_appends          [NUM_QUEUES];
  longint      node_number            [ NUM_NODES];
  longint      node_cycle             [ NUM_NODES];
  longint      wrap_pops              [         2];
  int unsigned wrap_pair_pops = 0;

  function automatic void fail(input string what);
    model.fail(what);
  endfunction

  function automatic half_t half_of(input queue_t q);
    return half_of_queue(q);
  endfunction

  function automatic void model_reset();
    model.reset();
    for (int unsigned h = 0; h < HALVES; h++) begin
      req_pop[h] = 1'b0;
    end
    for (int unsigned l = 0; l < LANES; l++) begin
      req_app[l] = 1'b0;
    end
    free_nodes.fill(NODE_POOL, NUM_NODES);
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      queue_appends[q] = 0;
    end
  endfunction

  // Port actions, each updating the reference as the port is driven

  function automatic void do_append(input int unsigned l, input queue_t q);
    packet_t packet;
    packet.node  = free_nodes.take();
    packet.desc  = desc_t'({$urandom, $urandom});
    packet.lane  = lane_t'(l);
    app_valid[l] = 1'b1;
    app_queue[l] = q;
    app_node[l]  = packet.node;
    app_desc[l]  = packet.desc;
    model.append(l, q, packet);
    appends++;
    node_number[packet.node] = queue_appends[q];
    node_cycle[packet.node] = model.cycle;
    queue_appends[q]++;
  endfunction

  // A pop across the wrap takes a head whose stamp is above the other head's. Both
  // heads are in the table, which holds the appends of two cycles ago and earlier.
  function automatic void count_wrap_pop(input queue_t q);
    packet_t taken;
    packet_t other;
    taken = model.fifo[q][0];
    if (node_cycle[taken.node] > model.cycle - 2) begin
      return;
    end
    for (int unsigned index = 1; index < model.fifo[q].size(); index++) begin
      other = model.fifo[q][index];
      if (node_cycle[other.node] > model.cycle - 2) begin
        return;
      end
      if (other.lane != taken.lane) begin
        if (node_number[taken.node] % STAMP_SPAN > node_number[other.node] % STAMP_SPAN) begin
          wrap_pops[taken.lane]++;
        end
        return;
      end
    end
  endfunction

  function automatic void do_pop(input queue_t q);
    int unsigned h;
    h = half_of(q);
    if (!model.can_pop(q) || pop_valid[h]) begin
      fail($sformatf("testbench broke the pop rules on queue %0d", q));
      return;
    end
    count_wrap_pop(q);
    pop_valid[h] = 1'b1;
    pop_queue[h] = q;
    pop_tier[h] = tier_e'($urandom_range(3, 0));
    void'(model.pop(q, pop_tier[h]));
    pops++;
  endfunction

  function automatic void do_link(input int unsigned l, input cell_t cell_id, input cell_t next,
                                  input logic [HALVES-1:0] halves);
    link_valid[l] = 1'b1;
    link_cell[l] = cell_id;
    link_next[l] = next;
    link_halves[l] = halves;
    model.link('{lane: lane_t'(l), cell_id: cell_id}, next, halves);
    if (halves == '1) begin
      cov_both_halves++;
    end else begin
      cov_one_half++;
    end
  endfunction

  function automatic void do_read(input int unsigned h, input link_key_t key);
    if (!model.holds(h, key) || rd_valid[h]) begin
      return;
    end
    rd_valid[h] = 1'b1;
    rd_cell[h] = key.cell_id;
    rd_lane[h] = key.lane;
    model.read(h, key);
    reads++;
  endfunction

  // Outputs of the cycle against what the last cycle's inputs promised

  function automatic void check_outputs();
    for (int unsigned h = 0; h < HALVES; h++) begin
      model.check_done(h, done_valid[h], done_queue[h], done_node[h], done_desc[h], done_tier[h],
                       done_lane[h]);
      model.check_reports(h, report_valid[h], report_queue[h]);
      model.check_read(h, rd_next[h]);
      model.check_stat(h, stat_packets[h], rst_n);
    end
  endfunction

  // Random traffic of one cycle

  function automatic queue_t pick_queue();
    if (hot_only) begin
      return hot[$urandom_range(3, 0)];
    end
    return queue_t'($urandom_range(NUM_QUEUES - 1, 0));
  endfunction

  function automatic void random_step();
    queue_t candidates[$];
    cell_t  cell_id;
    for (int unsigned l = 0; l < LANES; l++) begin
      if ($urandom_range(99, 0) < app_rate && free_nodes.size() > 0) begin
        do_append(l, pick_queue());
      end
      if ($urandom_range(99, 0) < link_rate) begin
        cell_id = cell_t'($urandom_range(NUM_CELLS - 1, 0));
        do_link(l, cell_id, cell_t'($urandom), HALVES'($urandom_range(2 ** HALVES - 1, 1)));
      end
    end
    for (int unsigned h = 0; h < HALVES; h++) begin
      if ($urandom_range(99, 0) < pop_rate) begin
        candidates.delete();
        for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
          if (half_of(q) == half_t'(h) && model.can_pop(queue_t'(q))) begin
            candidates.push_back(queue_t'(q));
          end
        end
        if (candidates.size() > 0) begin
          do_pop(candidates[$urandom_range(candidates.size()-1, 0)]);
        end
      end
      if (model.recent.size() > 0 && $urandom_range(99, 0) < read_rate) begin
        do_read(h, model.recent[$urandom_range(model.recent.size()-1, 0)]);
      end
    end
  endfunction

  // One clock cycle: check this cycle's outputs, then drive its inputs

  task automatic tick();
    bit pair_queue;
    @(negedge clk);
    model.cycle++;
    check_outputs();
    if (rst_n) begin
      for (int unsigned h = 0; h < HALVES; h++) begin
        model.check_heads(h, head_ok[h], head_ts[h]);
      end
    end

    // Popped nodes may come back at once
    for (int unsigned h = 0; h < HALVES; h++) begin
      if (model.exp_done[h]) begin
        free_nodes.give(model.exp_done_packet[h].node);
      end
    end
    model.take_reports();
    for (int unsigned h = 0; h < HALVES; h++) begin
      model.check_empty(h, empty[h], queues_empty[h]);
    end

    for (int unsigned l = 0; l < LANES; l++) begin
      app_valid[l] = 1'b0;
      app_queue[l] = 'x;
      app_node[l] = 'x;
      app_desc[l] = 'x;
      link_valid[l] = 1'b0;
      link_cell[l] = 'x;
      link_next[l] = 'x;
      link_halves[l] = 'x;
    end
    for (int unsigned h = 0; h < HALVES; h++) begin
      pop_valid[h] = 1'b0;
      pop_queue[h] = 'x;
      pop_tier[h]  = TIER_STRICT;
      rd_valid[h]  = 1'b0;
      rd_cell[h]   = 'x;
      rd_lane[h]   = 'x;
    end
    model.clear();

    if (directed) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        if (req_app[l]) begin
          do_append(l, req_app_queue[l]);
        end
      end
      for (int unsigned h = 0; h < HALVES; h++) begin
        if (req_pop[h]) begin
          do_pop(req_pop_queue[h]);
        end
      end
    end else begin
      random_step();
    end

    // Cases: two appends to one queue, and those meeting a pop of it
    pair_queue = app_valid[0] && app_valid[1] && app_queue[0] == app_queue[1];
    if (pair_queue) begin
      cov_pair++;
    end

    for (int unsigned h = 0; h < HALVES; h++) begin
      stat_queue[h] = queue_t'($urandom_range(NUM_QUEUES - 1, 0));
      model.stat(h, stat_queue[h]);
      if (pop_valid[h] && model.exp_done_packet[h].lane == lane_t'(1)
          && model.fifo[pop_queue[h]].size() > 0
          && model.fifo[pop_queue[h]][0].lane == lane_t'(0)) begin
        cov_lane1_first++;
      end
    end

    for (int unsigned l = 0; l < LANES; l++) begin
      req_app[l] = 1'b0;
    end
    for (int unsigned h = 0; h < HALVES; h++) begin
      req_pop[h] = 1'b0;
    end
  endtask

  // Directed building blocks: appends of this cycle on the two lanes, and a pop of q

  task automatic step(input queue_t q, input bit lane0, input bit lane1, input bit pop);
    req_app[0] = lane0;
    req_app_queue[0] = q;
    req_app[1] = lane1;
    req_app_queue[1] = q;
    if (pop) begin
      if (!model.pop_ready(q)) begin
        fail($sformatf("directed pop of queue %0d breaks the pop rules", q));
      end
      req_pop[half_of(q)] = 1'b1;
      req_pop_queue[half_of(q)] = q;
    end
    tick();
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) tick();
  endtask

  task automatic drain(input queue_t q);
    int unsigned guard = 0;
    while ((model.fifo[q].size() > 0 || model.exp_report[0] || model.exp_report[1])
           && guard < DRAIN_LIMIT) begin
      req_pop[half_of(q)] = model.pop_ready(q);
      req_pop_queue[half_of(q)] = q;
      tick();
      guard++;
    end
    if (model.fifo[q].size() > 0) begin
      fail($sformatf("queue %0d did not drain", q));
    end
    idle(2);
  endtask

  // Counterexample of the model with equal stamps for one cycle's pair, ties to lane 1:
  // two appends to an empty queue in one cycle, then its pops
  task automatic model_case_equal_stamps(input queue_t q);
    drain(q);
    step(q, 1, 1, 0);
    step(q, 0, 0, 0);
    step(q, 0, 0, 1);
    drain(q);
  endtask

  // Counterexample of the model with stamps no wider than a node id: after a pop the
  // two heads lie half the stamp range apart, and the younger lane-1 head looks older
  task automatic model_case_stamp_alias(input queue_t q);
    drain(q);
    step(q, 0, 1, 0);
    step(q, 1, 0, 0);
    step(q, 1, 0, 0);
    step(q, 1, 0, 0);
    step(q, 1, 0, 0);
    step(q, 0, 1, 1);
    step(q, 0, 0, 0);
    step(q, 0, 0, 1);
    drain(q);
  endtask

  // Counterexample of the model with the link write decided on any pop of the queue:
  // a pop that takes the lane-1 head made lane 0's append to its two-packet sub-queue
  // skip the link write
  task automatic model_case_lane_write(input queue_t q);
    drain(q);
    step(q, 0, 1, 0);
    step(q, 1, 0, 0);
    step(q, 1, 0, 0);
    step(q, 1, 0, 0);
    step(q, 0, 0, 1);
    drain(q);
  endtask

  // The one-lane counterexamples, on one lane of a two-lane queue
  task automatic one_lane_cases(input queue_t q, input bit lane);
    drain(q);
    repeat (3) step(q, !lane, lane, 0);
    step(q, 0, 0, 1);
    drain(q);
    repeat (4) step(q, !lane, lane, 0);
    step(q, 0, 0, 0);
    step(q, 0, 0, 1);
    step(q, 0, 0, 0);
    step(q, 0, 0, 1);
    drain(q);
    step(q, !lane, lane, 0);
    step(q, 0, 0, 1);
    drain(q);
  endtask

  // Appends of one or both lanes staged in the cycle of a pop of a queue holding
  // zero or one packet, the one packet in either sub-queue
  task automatic pop_meets_pair(input queue_t q);
    for (int unsigned held = 0; held <= 2; held++) begin
      for (int unsigned lanes = 1; lanes <= 3; lanes++) begin
        drain(q);
        if (held > 0) begin
          step(q, held == 1, held == 2, 0);
          idle(2);
        end
        step(q, lanes[0], lanes[1], 0);
        if (lanes == 3 && held > 0) begin
          cov_pair_pop_one++;
        end
        if (lanes == 3 && held == 0) begin
          cov_pair_pop_empty++;
        end
        step(q, 0, 0, 1);
        step(q, lanes[1], lanes[0], 0);
        step(q, 0, 0, 1);
        drain(q);
      end
    end
  endtask

  // Both lanes append to one queue every cycle while it is popped every second cycle
  task automatic pair_stream(input queue_t q, input int unsigned cycles);
    drain(q);
    for (int unsigned index = 0; index < cycles; index++) begin
      step(q, 1, 1, index[0] && model.pop_ready(q));
    end
    drain(q);
  endtask

  // Cell links written for one half or both, read back in each half
  task automatic link_halves_case();
    link_key_t key;
    for (int unsigned l = 0; l < LANES; l++) begin
      key.lane = lane_t'(l);
      key.cell_id = cell_t'($urandom_range(NUM_CELLS - 1, 0));
      do_link(l, key.cell_id, cell_t'($urandom), '1);
      tick();
      for (int unsigned h = 0; h < HALVES; h++) begin
        do_read(h, key);
      end
      tick();
      for (int unsigned h = 0; h < HALVES; h++) begin
        do_link(l, key.cell_id, cell_t'($urandom), HALVES'(1 << h));
        do_read(0, key);
        do_read(1, key);
        tick();
        do_read(0, key);
        do_read(1, key);
        tick();
      end
    end
    idle(2);
  endtask

  // Pops across the stamp wrap. A queue's stamps count its appends modulo STAMP_SPAN,
  // and the case appends more than STAMP_SPAN packets to one queue while it is popped
  // every second cycle. Away from the wrap the queue holds one to three packets, with
  // single appends on both lanes and pairs staged for the pop of the one-packet queue.
  // Before each wrap it grows, and the lead lane alone takes the last WRAP_RUN / 2
  // stamps. Once the other lane's head has wrapped, every pop of that run compares a
  // head from before the wrap with one from after it. The lead lane alternates from one
  // wrap to the next, and a lane-0 lead ends in a pair whose lane-1 packet takes stamp 0.
  task automatic stamp_wrap(input queue_t q);
    longint start;
    longint cycle_index = 0;
    int unsigned singles = 0;
    lane_t single_lane = '0;
    int unsigned held;
    int unsigned before_wrap;
    int unsigned post_left = 0;
    int unsigned crossings = 0;
    lane_t lead = '0;
    bit pop;
    bit lane0;
    bit lane1;
    drain(q);
    start = appends;
    while (appends - start <= longint'(STAMP_SPAN) || crossings < WRAP_CROSSINGS || post_left > 0
           || model.fifo[q].size() > 2) begin
      held = model.fifo[q].size();
      // Appends still to come before the one that takes stamp 0
      before_wrap = (STAMP_SPAN - int'(queue_appends[q] % STAMP_SPAN)) % STAMP_SPAN;
      pop = model.pop_ready(q);
      lane0 = 1'b0;
      lane1 = 1'b0;
      if (post_left > 0) begin
        // After the wrap: pairs and the other lane's singles
        lane0 = cycle_index[0] == 1'b0 || lead == 1'b1;
        lane1 = cycle_index[0] == 1'b0 || lead == 1'b0;
      end else if (before_wrap <= WRAP_RUN / 2) begin
        // The lead run, a lane-0 lead ending in a pair across the wrap
        lane0 = lead == 1'b0;
        lane1 = lead == 1'b1 || before_wrap == 1;
      end else if (before_wrap <= WRAP_RUN) begin
        // Growing: a pair, then a single on each lane
        lane0 = cycle_index % 3 != 2;
        lane1 = cycle_index % 3 != 1;
      end else if (held > 2) begin
        // Draining back to the steady pattern, a single every eighth cycle
        lane0 = cycle_index % 16 == 0;
        lane1 = cycle_index % 16 == 8;
      end else if (pop) begin
        // Steady: two singles, one per lane in turn, after each pair
        if (held == 2 && singles < 2) begin
          lane0 = single_lane == 1'b0;
          lane1 = single_lane == 1'b1;
          single_lane = ~single_lane;
          singles++;
        end
      end else if (held <= 1) begin
        // A pair staged for the pop of the queue holding one packet
        lane0 = 1'b1;
        lane1 = 1'b1;
        singles = 0;
      end
      if (pop && model.avail[q] == 1 && model.exp_report[0] && model.exp_report[1]
          && model.exp_report_queue[0] == q && model.exp_report_queue[1] == q) begin
        wrap_pair_pops++;
      end
      // Appends of this step that reach stamp 0 start the run after the wrap
      if (before_wrap < 32'(lane0) + 32'(lane1) && post_left == 0) begin
        crossings++;
        post_left = WRAP_RUN;
      end else if (post_left > 0) begin
        post_left -= post_left < 32'(lane0) + 32'(lane1) ? post_left : 32'(lane0) + 32'(lane1);
        if (post_left == 0) begin
          lead = ~lead;
        end
      end

      step(q, lane0, lane1, pop);
      cycle_index++;
    end
    stamp_appends = appends - start;
    drain(q);
    $display("tb_queue_link_lanes: stamp wrap of queue %0d: %0d appends, %0d wraps, %s", q,
             stamp_appends, crossings, $sformatf(
             "%0d pops across the wrap (%0d from lane 0, %0d from lane 1), %0d pairs meeting a pop of the one-packet queue",
             wrap_pops[0] + wrap_pops[1], wrap_pops[0], wrap_pops[1], wrap_pair_pops));
  endtask

  task automatic random_phase(input int unsigned cycles, input int unsigned app,
                              input int unsigned pop_in, input int unsigned link_in,
                              input int unsigned read_in, input bit hot_in);
    directed  = 1'b0;
    app_rate  = app;
    pop_rate  = pop_in;
    link_rate = link_in;
    read_rate = read_in;
    hot_only  = hot_in;
    idle(cycles);
    app_rate  = 0;
    link_rate = 0;
    read_rate = 0;
    pop_rate  = 100;
    idle(600);
    directed = 1'b1;
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      drain(queue_t'(q));
    end
  endtask

  initial begin
    model_reset();
    for (int unsigned l = 0; l < LANES; l++) begin
      app_valid[l]  = 1'b0;
      link_valid[l] = 1'b0;
    end
    for (int unsigned h = 0; h < HALVES; h++) begin
      pop_valid[h]  = 1'b0;
      rd_valid[h]   = 1'b0;
      rd_lane[h]    = '0;
      stat_queue[h] = '0;
    end
    wrap_pops[0] = 0;
    wrap_pops[1] = 0;
    hot[0] = queue_t'($urandom_range(NUM_QUEUES - 1, 0));
    hot[1] = hot[0] ^ queue_t'(8);
    hot[2] = hot[0] ^ queue_t'(1);
    hot[3] = hot[0] ^ queue_t'(9);
    idle(4);
    rst_n = 1'b1;
    idle(2);

    // Counterexamples of the pipeline model, in both halves
    for (int unsigned index = 0; index < 2; index++) begin
      model_case_equal_stamps(hot[index]);
      model_case_stamp_alias(hot[index]);
      model_case_lane_write(hot[index]);
      one_lane_cases(hot[index], 1'b0);
      one_lane_cases(hot[index], 1'b1);
    end

    // Pairs of appends, alone and with pops of small queues
    pop_meets_pair(hot[0]);
    pop_meets_pair(hot[1]);
    pair_stream(hot[2], 200);
    link_halves_case();

    // Random traffic on four queues of both halves, then on all queues
    random_phase(4000, 70, 90, 30, 50, 1'b1);
    random_phase(4000, 60, 80, 30, 50, 1'b0);

    stamp_wrap(hot[3]);

    model.require(cov_pair > 0, "two appends to one queue in a cycle");
    model.require(cov_pair_pop_one > 0, "two appends with a pop of the one-packet queue");
    model.require(cov_pair_pop_empty > 0, "two appends with a pop of the empty queue");
    model.require(cov_lane1_first > 0, "lane 1 head older than a lane 0 packet");
    model.require(cov_both_halves > 0, "cell links written into both halves");
    model.require(cov_one_half > 0, "cell links written into one half");
    model.require(stamp_appends > longint'(STAMP_SPAN), "stamp wrap");
    model.require(wrap_pops[0] + wrap_pops[1] > 0, "pops across the stamp wrap");
    model.require(wrap_pair_pops > 0, "pairs meeting a pop of the one-packet queue in the wrap case");

    if (model.errors != 0) begin
      $fatal(1, "tb_queue_link_lanes: FAIL, %0d mismatches", model.errors);
    end
    $display("tb_queue_link_lanes: PASS (%0d cycles, %0d appends, %0d pops, %s)", model.cycle,
             appends, pops, $sformatf("%0d cell-link reads, %0d output checks", reads, model.checks));
    $finish;
  end

endmodule
