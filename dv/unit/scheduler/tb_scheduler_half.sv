// One half's egress scheduler against the testbench's own queue, egress and fair-share models
module tb_scheduler_half
  import ltm_pkg::*;
#(
    parameter int unsigned HALF = 0
) (
    output logic done
);

  localparam int unsigned HIST = 8;
  localparam int unsigned HIST_W = 3;
  localparam int unsigned PICK_LATENCY = 2;
  localparam int unsigned ANSWER_LATENCY = 1;
  localparam int unsigned EMIT_LATENCY = 2;
  localparam int unsigned MIN_QUANTUM_BYTES = 18432;

  typedef enum int unsigned {
    FEED_NONE,
    FEED_BACKLOG,
    FEED_RANDOM
  } feed_e;

  typedef struct {
    int unsigned cells;
    int unsigned ready;
  } entry_t;

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  logic [NUM_QUEUES-1:0] rx_pause = '0;

  always #1 clk = ~clk;

  ltm_slot_if slot ();
  ltm_queue_if queue ();
  ltm_egress_if egress ();
  ltm_port_if port ();
  ltm_cfg_if cfg ();
  ltm_sched_cfg_if sched_cfg ();
  ltm_age_if age ();

  // The model numbers the half's ports 0, 1, 2 and 3, and their queues from 0, and runs the
  // one-lane sequences of two and four ports. With two halves the design sees port
  // number p * 2 + HALF and the 4x100G or 8x50G code, so the interfaces are translated.
  if (LANES == 1) begin : g_dut
    ltm_scheduler u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .rx_pause (rx_pause),
        .slot     (slot.sched),
        .queue    (queue.sched),
        .egress   (egress.sched),
        .port     (port.sched),
        .sched_cfg(sched_cfg.sched),
        .age      (age.sched),
        .cfg      (cfg.sched)
    );
  end else begin : g_dut
    ltm_slot_if dut_slot ();
    ltm_queue_if dut_queue ();
    ltm_egress_if dut_egress ();
    ltm_port_if dut_port ();
    ltm_cfg_if dut_cfg ();
    ltm_sched_cfg_if dut_sched_cfg ();
    ltm_age_if dut_age ();
    logic [NUM_QUEUES-1:0] dut_rx_pause;

    function automatic port_t port_number(input int unsigned index);
      return port_t'(index * HALVES + HALF);
    endfunction

    function automatic queue_t queue_number(input int unsigned index);
      return {port_number(index / NUM_CLASSES), CLASS_W'(index % NUM_CLASSES)};
    endfunction

    function automatic int unsigned queue_index(input queue_t number);
      return 32'(port_of_queue(number)) / HALVES * NUM_CLASSES + 32'(number) % NUM_CLASSES;
    endfunction

    ltm_scheduler #(
        .HALF(HALF)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .rx_pause (dut_rx_pause),
        .slot     (dut_slot.sched),
        .queue    (dut_queue.sched),
        .egress   (dut_egress.sched),
        .port     (dut_port.sched),
        .sched_cfg(dut_sched_cfg.sched),
        .age      (dut_age.sched),
        .cfg      (dut_cfg.sched)
    );

    // Slots, pops and their answers
    assign dut_slot.slot_valid = slot.slot_valid;
    assign dut_slot.slot_port = port_number(32'(slot.slot_port));
    assign queue.pop_valid = dut_queue.pop_valid;
    assign queue.pop_queue = queue_t'(queue_index(dut_queue.pop_queue));
    assign queue.pop_tier = dut_queue.pop_tier;
    assign dut_queue.done_valid = queue.done_valid;
    assign dut_queue.done_queue = queue_number(32'(queue.done_queue));
    assign dut_queue.done_node = queue.done_node;
    assign dut_queue.done_desc = queue.done_desc;
    assign dut_queue.done_tier = queue.done_tier;
    assign dut_queue.app_valid = queue.app_valid;
    assign dut_queue.app_queue = queue_number(32'(queue.app_queue));
    assign dut_egress.maint_room = egress.maint_room;

    // Settings. The one-lane codes of two and four ports are the 4x100G and 8x50G codes.
    assign dut_cfg.mode = cfg.mode == MODE_2X100G ? MODE_4X100G : MODE_8X50G;
    assign dut_cfg.dwrr_quantum = cfg.dwrr_quantum;
    assign dut_sched_cfg.age_tick = sched_cfg.age_tick;
    assign dut_sched_cfg.age_limit = sched_cfg.age_limit;
    assign dut_sched_cfg.commit = sched_cfg.commit;

    // Per queue and per port, the other half's numbers left at zero
    for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
      if (q < HALF_QUEUES) begin : g_local
        assign egress.inflight[q] = dut_egress.inflight[queue_number(q)];
      end else begin : g_unused
        assign egress.inflight[q] = 1'b0;
      end
      if (32'(port_of_queue(queue_t'(q))) % HALVES == HALF) begin : g_own
        localparam int unsigned INDEX = queue_index(queue_t'(q));
        assign dut_egress.drain[q] = egress.drain[INDEX];
        assign dut_queue.empty[q] = queue.empty[INDEX];
        assign dut_age.due[q] = age.due[INDEX];
        assign dut_rx_pause[q] = rx_pause[INDEX];
        assign dut_cfg.dwrr_weight[q] = cfg.dwrr_weight[INDEX];
        assign dut_sched_cfg.guar_bytes[q] = sched_cfg.guar_bytes[INDEX];
        assign dut_sched_cfg.q_rate[q] = sched_cfg.q_rate[INDEX];
        assign dut_sched_cfg.q_burst[q] = sched_cfg.q_burst[INDEX];
      end else begin : g_other
        assign dut_egress.drain[q] = 1'b0;
        assign dut_queue.empty[q] = 1'b1;
        assign dut_age.due[q] = 1'b0;
        assign dut_rx_pause[q] = 1'b0;
        assign dut_cfg.dwrr_weight[q] = '0;
        assign dut_sched_cfg.guar_bytes[q] = '0;
        assign dut_sched_cfg.q_rate[q] = '0;
        assign dut_sched_cfg.q_burst[q] = '0;
      end
    end

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      if (p < HALF_PORTS) begin : g_local
        assign port.sched_idle[p] = dut_port.sched_idle[port_number(p)];
      end else begin : g_unused
        assign port.sched_idle[p] = 1'b1;
      end
      if (p % HALVES == HALF) begin : g_own
        localparam int unsigned INDEX = p / HALVES;
        assign dut_port.up[p] = port.up[INDEX];
        assign dut_slot.credit_ok[p] = slot.credit_ok[INDEX];
        assign dut_egress.committed[p] = egress.committed[INDEX];
        assign dut_sched_cfg.strict[p] = sched_cfg.strict[INDEX];
        assign dut_sched_cfg.guar_period[p] = sched_cfg.guar_period[INDEX];
        assign dut_sched_cfg.p_rate[p] = sched_cfg.p_rate[INDEX];
        assign dut_sched_cfg.p_burst[p] = sched_cfg.p_burst[INDEX];
      end else begin : g_other
        assign dut_port.up[p] = 1'b0;
        assign dut_slot.credit_ok[p] = 1'b0;
        assign dut_egress.committed[p] = '0;
        assign dut_sched_cfg.strict[p] = '0;
        assign dut_sched_cfg.guar_period[p] = '0;
        assign dut_sched_cfg.p_rate[p] = '0;
        assign dut_sched_cfg.p_burst[p] = '0;
      end
    end
  end

  localparam int unsigned RESET_BURST = 18432;
  localparam int unsigned RESET_PERIOD = 65536;
  localparam real RATE_UNIT = 65536.0;

  // Test settings, changed on the falling edge only
  breakout_e                    mode;
  logic                         running;
  feed_e                        feed            [NUM_QUEUES];
  int unsigned                  feed_len        [NUM_QUEUES];
  int unsigned                  feed_depth      [NUM_QUEUES];
  int unsigned                  feed_percent    [NUM_QUEUES];
  int unsigned                  feed_cap        [NUM_QUEUES];
  logic        [ NUM_PORTS-1:0] stall;
  int                           reset_append;
  int unsigned                  slot_period;

  // Queue and egress models
  int unsigned                  cycle;
  int unsigned                  lens            [NUM_QUEUES] [        $];
  int unsigned                  queued_cells    [NUM_QUEUES];
  int unsigned                  waiting         [NUM_QUEUES];
  int unsigned                  requests        [         $];
  entry_t                       fifo            [ NUM_PORTS] [        $];
  int unsigned                  last_pop        [NUM_QUEUES];
  int unsigned                  slot_count      [ NUM_PORTS];
  int unsigned                  last_maint_slot [ NUM_PORTS];
  logic        [ NUM_PORTS-1:0] maint_seen;

  // History, indexed by cycle modulo HIST
  logic                         hist_slot_valid [      HIST];
  port_t                        hist_slot_port  [      HIST];
  int unsigned                  hist_slot_index [      HIST];
  int unsigned                  hist_committed  [      HIST] [NUM_PORTS];
  int unsigned                  hist_dwrr_cells [      HIST] [NUM_PORTS];
  logic        [NUM_QUEUES-1:0] hist_due        [      HIST];

  // Run lengths of input levels, in cycles up to the current one
  int unsigned                  pause_run       [NUM_QUEUES];
  int unsigned                  drain_run       [NUM_QUEUES];
  int unsigned                  clear_run       [NUM_QUEUES];
  int unsigned                  down_run        [ NUM_PORTS];

  // Statistics
  int unsigned                  pops            [NUM_QUEUES];
  int unsigned                  maint_pops      [NUM_QUEUES];
  int unsigned                  age_pops        [NUM_QUEUES];
  int unsigned                  tier_pops       [NUM_QUEUES] [        5];
  int unsigned                  bytes           [NUM_QUEUES];
  int unsigned                  appends         [NUM_QUEUES];
  int unsigned                  drops           [NUM_QUEUES];
  int unsigned                  emitted         [ NUM_PORTS];
  int unsigned                  pop_cycles;
  int unsigned                  emit_cycles;
  int unsigned                  window_cycles;

  // Classes and tiers of each port's picks in order, while logging
  logic                         log_picks;
  int unsigned                  picked_class    [ NUM_PORTS] [        $];
  tier_e                        picked_tier     [ NUM_PORTS] [        $];

  // Values driven in the next cycle
  logic                         next_done_valid;
  queue_t                       next_done_queue;
  tier_e                        next_done_tier;
  int unsigned                  next_done_len;
  logic                         next_app_valid;
  queue_t                       next_app_queue;
  logic                         next_slot_valid;
  port_t                        next_slot_port;
  int unsigned                  next_committed  [ NUM_PORTS];

  function automatic int unsigned ports_in_mode(input breakout_e m);
    case (m)
      MODE_2X100G: return 2;
      MODE_4X50G:  return 4;
      MODE_8X25G:  return 8;
      default:     return 8;
    endcase
  endfunction

  function automatic int unsigned cells_in(input int unsigned len);
    return (len + CELL_BYTES - 1) / CELL_BYTES;
  endfunction

  // Picks allowed per port: slots from a pick to the first slot its cell may leave
  // in, plus the slot of the cell leaving now
  function automatic int unsigned commit_limit(input breakout_e m);
    int unsigned spacing;
    int unsigned delay;
    spacing = ports_in_mode(m);
    delay   = PICK_LATENCY + ANSWER_LATENCY + EMIT_LATENCY;
    return (delay + spacing - 1) / spacing + 1;
  endfunction

  task automatic fail(input string text);
    $fatal(1, "FAIL cycle %0d: %s", cycle, text);
  endtask

  // Model reset, with the design
  task automatic model_clear();
    cycle = 0;
    requests.delete();
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      lens[q].delete();
      queued_cells[q] = 0;
      waiting[q] = 0;
      last_pop[q] = 0;
      pause_run[q] = 0;
      drain_run[q] = 0;
      clear_run[q] = 0;
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      fifo[p].delete();
      slot_count[p] = 0;
      last_maint_slot[p] = 0;
      down_run[p] = 0;
      next_committed[p] = 0;
    end
    maint_seen = '0;
    for (int unsigned h = 0; h < HIST; h++) begin
      hist_slot_valid[h] = 1'b0;
      hist_slot_port[h] = '0;
      hist_slot_index[h] = 0;
      hist_due[h] = '0;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        hist_committed[h][p]  = 0;
        hist_dwrr_cells[h][p] = 0;
      end
    end
    next_done_valid = 1'b0;
    next_done_queue = '0;
    next_done_tier  = TIER_DWRR;
    next_done_len   = 0;
    next_app_valid  = 1'b0;
    next_app_queue  = '0;
    next_slot_valid = 1'b0;
    next_slot_port  = '0;
  endtask

  task automatic clear_stats();
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      pops[q] = 0;
      maint_pops[q] = 0;
      age_pops[q] = 0;
      for (int unsigned t = 0; t < 5; t++) begin
        tier_pops[q][t] = 0;
      end
      bytes[q]   = 0;
      appends[q] = 0;
      drops[q]   = 0;
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      emitted[p] = 0;
    end
    pop_cycles = 0;
    emit_cycles = 0;
    window_cycles = 0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      picked_class[p].delete();
      picked_tier[p].delete();
    end
  endtask

  // Inputs seen in this cycle
  function automatic logic [HIST_W-1:0] hist_at(input int unsigned at);
    return HIST_W'(at % HIST);
  endfunction

  task automatic observe();
    logic [HIST_W-1:0] h;
    h = hist_at(cycle);
    hist_slot_valid[h] = slot.slot_valid;
    hist_slot_port[h] = slot.slot_port;
    hist_due[h] = age.due;
    if (slot.slot_valid) begin
      slot_count[slot.slot_port]++;
      hist_slot_index[h] = slot_count[slot.slot_port];
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      hist_committed[h][p] = int'(egress.committed[p]);
      hist_dwrr_cells[h][p] = 0;
      down_run[p] = port.up[p] ? 0 : down_run[p] + 1;
      if (!port.up[p]) begin
        maint_seen[p] = 1'b0;
      end
    end
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      pause_run[q] = rx_pause[q] ? pause_run[q] + 1 : 0;
      drain_run[q] = egress.drain[q] ? drain_run[q] + 1 : 0;
      clear_run[q] = egress.drain[q] ? 0 : clear_run[q] + 1;
    end
  endtask

  // Pop request of this cycle against the queue model
  task automatic check_pop();
    queue_t q;
    port_t p;
    logic [HIST_W-1:0] h_slot;
    int unsigned flight;
    int unsigned len;

    next_done_valid = 1'b0;
    window_cycles++;
    if (!queue.pop_valid) begin
      return;
    end
    pop_cycles++;
    q = queue.pop_queue;
    p = port_of_queue(q);
    if (lens[q].size() == 0) begin
      fail($sformatf("pop of queue %0d, which holds no packet", q));
    end
    if (last_pop[q] != 0 && cycle < last_pop[q] + 2) begin
      fail($sformatf("pops of queue %0d one cycle apart", q));
    end
    // An aged head is taken only with no other pop of its queue in the pipeline when
    // stage 1 looked: none picked then, popping then, or answering then
    if (queue.pop_tier == TIER_AGE && last_pop[q] != 0 && cycle <= last_pop[q] + 3) begin
      fail($sformatf("aging pop of queue %0d %0d cycles after its last pop", q, cycle - last_pop[q]
           ));
    end
    last_pop[q] = cycle;

    h_slot = hist_at(cycle - PICK_LATENCY);
    if (cycle < PICK_LATENCY || !hist_slot_valid[h_slot] || hist_slot_port[h_slot] != p) begin
      fail($sformatf("pop of queue %0d outside a slot of port %0d", q, p));
    end

    if (queue.pop_tier == TIER_STRICT && !sched_cfg.strict[p][q%NUM_CLASSES]) begin
      fail($sformatf("strict pop of queue %0d, which is not strict", q));
    end
    if ((queue.pop_tier == TIER_GUAR || queue.pop_tier == TIER_DWRR)
        && sched_cfg.strict[p][q%NUM_CLASSES]) begin
      fail($sformatf("tier %0d pop of strict queue %0d", queue.pop_tier, q));
    end
    if (queue.pop_tier == TIER_GUAR && sched_cfg.guar_bytes[q] == '0) begin
      fail($sformatf("guaranteed pop of queue %0d without a guarantee", q));
    end

    if (!maint_tier(queue.pop_tier)) begin
      if (down_run[p] >= PICK_LATENCY + 1) begin
        fail($sformatf("pick of queue %0d while port %0d is down", q, p));
      end
      if (pause_run[q] >= PICK_LATENCY + 2) begin
        fail($sformatf("pick of paused queue %0d", q));
      end
      if (drain_run[q] >= PICK_LATENCY + 1) begin
        fail($sformatf("pick of draining queue %0d", q));
      end
      // Committed cells at the slot plus the cells of picks not yet counted in them
      flight = 0;
      for (int unsigned back = 1; back <= PICK_LATENCY + ANSWER_LATENCY; back++) begin
        flight += hist_dwrr_cells[hist_at(cycle-back)][p];
      end
      if (hist_committed[h_slot][p] + flight >= commit_limit(mode)) begin
        fail($sformatf(
             "pick for port %0d with %0d cells committed and %0d cells in flight",
             p,
             hist_committed[h_slot][p],
             flight
             ));
      end
      hist_dwrr_cells[hist_at(cycle)][p] = cells_in(lens[q][0]);
    end else if (queue.pop_tier == TIER_MAINT || queue.pop_tier == TIER_AGE) begin
      if (queue.pop_tier == TIER_MAINT && clear_run[q] >= PICK_LATENCY + 1) begin
        fail($sformatf("maintenance pop of queue %0d without drain", q));
      end
      if (queue.pop_tier == TIER_AGE && !hist_due[h_slot][q]) begin
        fail($sformatf("aging pop of queue %0d, not due at its pick", q));
      end
      if (down_run[p] == 0) begin
        if (maint_seen[p] && hist_slot_index[h_slot] < last_maint_slot[p] + 8) begin
          fail($sformatf(
               "maintenance pops of up port %0d %0d slots apart",
               p,
               hist_slot_index[h_slot] - last_maint_slot[p]
               ));
        end
        maint_seen[p] = 1'b1;
      end
      last_maint_slot[p] = hist_slot_index[h_slot];
      if (queue.pop_tier == TIER_MAINT) begin
        maint_pops[q]++;
      end else begin
        age_pops[q]++;
      end
    end else begin
      fail($sformatf("pop of queue %0d with tier %0d", q, queue.pop_tier));
    end

    if (log_picks) begin
      picked_class[p].push_back(q % NUM_CLASSES);
      picked_tier[p].push_back(queue.pop_tier);
    end
    len = lens[q].pop_front();
    queued_cells[q] -= cells_in(len);
    pops[q]++;
    tier_pops[q][int'(queue.pop_tier)]++;
    bytes[q] += len;
    next_done_valid = 1'b1;
    next_done_queue = q;
    next_done_tier  = queue.pop_tier;
    next_done_len   = len;
  endtask

  // In flight: from the pop through the cycle of its answer
  task automatic check_inflight();
    logic [NUM_QUEUES-1:0] expect_inflight;
    expect_inflight = '0;
    if (queue.pop_valid) begin
      expect_inflight[queue.pop_queue] = 1'b1;
    end
    if (queue.done_valid) begin
      expect_inflight[queue.done_queue] = 1'b1;
    end
    if (egress.inflight !== expect_inflight) begin
      fail($sformatf("inflight %h, expected %h", egress.inflight, expect_inflight));
    end
  endtask

  // Descriptor FIFOs: one cell per slot of the port, first cell two cycles after done
  task automatic egress_step();
    port_t p;
    logic  emit;
    emit = 1'b0;
    if (slot.slot_valid) begin
      p = slot.slot_port;
      if (!stall[p] && fifo[p].size() != 0 && fifo[p][0].ready <= cycle) begin
        fifo[p][0].cells--;
        if (fifo[p][0].cells == 0) begin
          void'(fifo[p].pop_front());
        end
        emitted[p]++;
        emit = 1'b1;
      end
    end
    if (emit) begin
      emit_cycles++;
    end
    if (queue.done_valid && !maint_tier(queue.done_tier)) begin
      entry_t entry;
      entry.cells = cells_in(int'(queue.done_desc.len));
      entry.ready = cycle + EMIT_LATENCY;
      fifo[port_of_queue(queue.done_queue)].push_back(entry);
    end
    for (int unsigned pp = 0; pp < NUM_PORTS; pp++) begin
      int unsigned total;
      total = 0;
      for (int unsigned i = 0; i < fifo[pp].size(); i++) begin
        total += fifo[pp][i].cells;
      end
      next_committed[pp] = (total > 255) ? 255 : total;
    end
  endtask

  // Appends, one per cycle, reported in the next cycle
  task automatic feed_step();
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      case (feed[q])
        FEED_BACKLOG: begin
          if (lens[q].size() + waiting[q] < feed_depth[q]) begin
            requests.push_back(q);
            waiting[q]++;
          end
        end
        FEED_RANDOM: begin
          if (slot.slot_valid && slot.slot_port == port_of_queue(
                  queue_t'(q)
              ) && $urandom_range(
                  99
              ) < feed_percent[q]) begin
            if (queued_cells[q] + (waiting[q] + 1) * cells_in(feed_len[q]) <= feed_cap[q]) begin
              requests.push_back(q);
              waiting[q]++;
            end else begin
              drops[q]++;
            end
          end
        end
        default: ;
      endcase
    end
    next_app_valid = 1'b0;
    if (requests.size() != 0) begin
      int unsigned q;
      q = requests.pop_front();
      waiting[q]--;
      lens[q].push_back(feed_len[q]);
      queued_cells[q] += cells_in(feed_len[q]);
      appends[q]++;
      next_app_valid = 1'b1;
      next_app_queue = queue_t'(q);
    end
  endtask

  task automatic slot_step();
    next_slot_valid = running;
    if (running && slot.slot_valid && int'(slot.slot_port) + 1 < slot_period) begin
      next_slot_port = slot.slot_port + 1'b1;
    end else begin
      next_slot_port = '0;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      model_clear();
      if (reset_append >= 0) begin
        requests.push_back(reset_append);
        waiting[reset_append]++;
        feed_step();
      end
    end else begin
      observe();
      check_inflight();
      check_pop();
      egress_step();
      feed_step();
      slot_step();
      cycle++;
    end
    queue.done_valid <= next_done_valid;
    queue.done_queue <= next_done_queue;
    queue.done_tier <= next_done_tier;
    queue.done_desc <= '0;
    queue.done_desc.len <= LEN_W'(next_done_len);
    queue.app_valid <= next_app_valid;
    queue.app_queue <= next_app_queue;
    slot.slot_valid <= next_slot_valid;
    slot.slot_port <= next_slot_port;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      egress.committed[p] <= 8'(next_committed[p]);
    end
  end

  // Weighted max-min fair shares of one port, demand as a fraction of the port
  function automatic void fair_shares(input real weight[NUM_CLASSES],
                                      input real demand[NUM_CLASSES],
                                      output real share[NUM_CLASSES]);
    logic [NUM_CLASSES-1:0] fixed;
    real left;
    logic changed;
    fixed = '0;
    left  = 1.0;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      share[c] = 0.0;
      if (demand[c] <= 0.0) begin
        fixed[c] = 1'b1;
      end
    end
    changed = 1'b1;
    while (changed) begin
      real total_weight;
      changed = 1'b0;
      total_weight = 0.0;
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        if (!fixed[c]) total_weight += weight[c];
      end
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        if (!fixed[c] && demand[c] < left * weight[c] / total_weight) begin
          share[c] = demand[c];
          left -= demand[c];
          fixed[c] = 1'b1;
          changed  = 1'b1;
        end
      end
      if (!changed) begin
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          if (!fixed[c]) share[c] = left * weight[c] / total_weight;
        end
      end
    end
  endfunction

  // Test steps
  // A period of zero gives the mode's own slot order.
  task automatic start(input breakout_e m, input int unsigned period = 0);
    @(negedge clk);
    rst_n = 1'b0;
    running = 1'b0;
    mode = m;
    slot_period = (period != 0) ? period : ports_in_mode(m);
    stall = '0;
    rx_pause = '0;
    reset_append = -1;
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      feed[q] = FEED_NONE;
      feed_len[q] = CELL_BYTES;
      feed_depth[q] = 0;
      feed_percent[q] = 0;
      feed_cap[q] = 0;
      cfg.dwrr_weight[q] = '0;
    end
    cfg.mode = m;
    cfg.dwrr_quantum = QUANTUM_W'(MIN_QUANTUM_BYTES);
    sched_cfg.strict = '{default: '0};
    sched_cfg.guar_bytes = '{default: '0};
    sched_cfg.guar_period = '{default: PERIOD_W'(RESET_PERIOD)};
    sched_cfg.q_rate = '{default: '0};
    sched_cfg.q_burst = '{default: BURST_W'(RESET_BURST)};
    sched_cfg.p_rate = '{default: '0};
    sched_cfg.p_burst = '{default: BURST_W'(RESET_BURST)};
    sched_cfg.age_tick = AGE_TICK_W'(MIN_AGE_TICK);
    sched_cfg.age_limit = '{default: '0};
    sched_cfg.commit = 1'b0;
    age.due = '0;
    port.up = '0;
    egress.drain = '0;
    egress.maint_room = 1'b1;
    log_picks = 1'b0;
    clear_stats();
    repeat (3) @(negedge clk);
    rst_n   = 1'b1;
    running = 1'b1;
  endtask

  task automatic run(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // One-cycle commit pulse with the settings written before it
  task automatic commit();
    sched_cfg.commit = 1'b1;
    @(negedge clk);
    sched_cfg.commit = 1'b0;
  endtask

  task automatic add_packets(input int unsigned q, input int unsigned count,
                             input int unsigned len);
    feed_len[q] = len;
    for (int unsigned i = 0; i < count; i++) begin
      requests.push_back(q);
      waiting[q]++;
    end
  endtask

  // One frame of the given cells and a random length within them, appended before the next
  task automatic append_frame(input int unsigned q, input int unsigned cells);
    while (requests.size() != 0) begin
      @(negedge clk);
    end
    add_packets(q, 1, (cells - 1) * CELL_BYTES + $urandom_range(CELL_BYTES, 1));
    @(negedge clk);
  endtask

  task automatic wait_egress_empty(input int unsigned limit);
    for (int unsigned i = 0; i < limit; i++) begin
      logic left;
      @(negedge clk);
      left = 1'b0;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (fifo[p].size() != 0) left = 1'b1;
      end
      if (!left) begin
        return;
      end
    end
    fail("descriptor FIFOs not empty");
  endtask

  task automatic expect_count(input string what, input int unsigned got, input int unsigned want);
    if (got != want) begin
      fail($sformatf("%s: %0d, expected %0d", what, got, want));
    end
  endtask

  task automatic wait_all_popped(input int unsigned limit);
    for (int unsigned i = 0; i < limit; i++) begin
      logic left;
      @(negedge clk);
      left = requests.size() != 0;
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        if (lens[q].size() != 0) left = 1'b1;
      end
      if (!left) begin
        run(10);
        return;
      end
    end
  endtask

  // Everything appended was popped exactly once
  task automatic expect_all_popped();
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      expect_count($sformatf("pops of queue %0d", q), pops[q], appends[q]);
      expect_count($sformatf("packets left in queue %0d", q), lens[q].size(), 0);
    end
  endtask

  task automatic expect_shares(input string name, input int unsigned p,
                               input real weight[NUM_CLASSES], input real demand[NUM_CLASSES]);
    real         share [NUM_CLASSES];
    int unsigned total;
    fair_shares(weight, demand, share);
    total = 0;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      total += bytes[p*NUM_CLASSES+c];
    end
    if (total == 0) begin
      fail($sformatf("%s: nothing sent", name));
    end
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      real got;
      got = real'(bytes[p*NUM_CLASSES+c]) / real'(total);
      if (weight[c] > 0.0) begin
        $display("%s: class %0d share %0.4f, expected %0.4f", name, c, got, share[c]);
      end
      if (got > share[c] + 0.02 || got < share[c] - 0.02) begin
        fail($sformatf("%s: class %0d share %0.4f, expected %0.4f", name, c, got, share[c]));
      end
    end
  endtask

  // One packet is picked once, two more packets twice
  task automatic test_single();
    start(MODE_2X100G);
    port.up = 8'h03;
    add_packets(3, 1, 256);
    add_packets(13, 1, 9216);
    run(40);
    expect_count("pops of a one-packet queue", pops[3], 1);
    expect_count("pops of a one-packet queue on port 1", pops[13], 1);
    add_packets(3, 2, 256);
    run(40);
    expect_count("pops after two more packets", pops[3], 3);
    expect_all_popped();
    $display("single packets: ok");
  endtask

  // Random appends to a few queues while they are being picked
  task automatic test_random_appends();
    int unsigned targets[6] = '{0, 1, 2, 8, 9, 15};
    start(MODE_2X100G);
    port.up = 8'h03;
    for (int unsigned i = 0; i < 3000; i++) begin
      @(negedge clk);
      if ($urandom_range(99) < 12) begin
        int unsigned q;
        q = targets[$urandom_range(5)];
        add_packets(q, $urandom_range(3) + 1, ($urandom_range(7) == 0) ? $urandom_range(
                    MAX_PKT_BYTES - 1) + 1 : $urandom_range(CELL_BYTES - 1) + 1);
      end
      if ($urandom_range(99) < 2) begin
        rx_pause[targets[$urandom_range(5)]] ^= 1'b1;
      end
    end
    rx_pause = '0;
    wait_all_popped(10000);
    expect_all_popped();
    $display("random appends: ok, %0d packets", pop_cycles);
  endtask

  // Maintenance pops: one in eight slots of an up port, every slot of a down port
  task automatic test_maintenance();
    start(MODE_2X100G);
    port.up = 8'h01;
    feed[0] = FEED_BACKLOG;
    feed_depth[0] = 8;
    egress.drain[2] = 1'b1;
    egress.drain[15:8] = '1;
    add_packets(2, 40, 512);
    add_packets(9, 20, 256);
    add_packets(12, 20, 256);
    run(800);
    expect_count("maintenance pops of the up port", maint_pops[2], 40);
    expect_count("maintenance pops of the down port", maint_pops[9] + maint_pops[12], 40);
    expect_count("picks of the down port", pops[9] + pops[12] - maint_pops[9] - maint_pops[12], 0);
    if (pops[0] < 300) begin
      fail($sformatf("only %0d picks beside the flush", pops[0]));
    end
    feed[0] = FEED_NONE;
    run(100);

    // One draining queue alone on the down port is popped in every slot
    add_packets(11, 1, 256);
    run(20);
    add_packets(11, 3, 256);
    run(20);
    expect_count("maintenance pops of a lone draining queue", maint_pops[11], 4);
    expect_all_popped();
    $display("maintenance: ok");
  endtask

  // A down port is never picked, and a paused class never
  task automatic test_down_and_pause();
    start(MODE_4X50G);
    port.up = 8'h0b;
    add_packets(16, 30, 256);
    feed[24] = FEED_BACKLOG;
    feed_depth[24] = 8;
    feed[25] = FEED_BACKLOG;
    feed_depth[25] = 8;
    rx_pause[25] = 1'b1;
    run(400);
    expect_count("pops of the down port", pops[16], 0);
    expect_count("pops of the paused class", pops[25], 0);
    rx_pause[25] = 1'b0;
    run(800);
    if (pops[25] < 10) begin
      fail("paused class not picked after the pause");
    end
    egress.drain[23:16] = '1;
    feed[24] = FEED_NONE;
    feed[25] = FEED_NONE;
    run(200);
    expect_count("maintenance pops of the down port", maint_pops[16], 30);
    expect_all_popped();
    $display("down port and pause: ok");
  endtask

  // DR-12: with emission stalled a port stops at the commit limit, then runs without a bubble
  task automatic test_commit_limit(input breakout_e m);
    int unsigned ports;
    int unsigned limit;
    start(m);
    ports   = ports_in_mode(m);
    limit   = commit_limit(m);
    port.up = 8'(ports_of_mode(m));
    stall   = '1;
    for (int unsigned p = 0; p < ports; p++) begin
      feed[p*NUM_CLASSES] = FEED_BACKLOG;
      feed_depth[p*NUM_CLASSES] = 16;
    end
    run(200);
    for (int unsigned p = 0; p < ports; p++) begin
      expect_count($sformatf("picks of stalled port %0d", p), pops[p*NUM_CLASSES], limit);
      expect_count($sformatf("committed cells of stalled port %0d", p), next_committed[p], limit);
    end
    stall = '0;
    run(200);
    clear_stats();
    run(2000);
    expect_count("cycles with a pop", pop_cycles, window_cycles);
    expect_count("cycles with an emitted cell", emit_cycles, window_cycles);
    $display("commit limit %0d in %0d-port mode: ok", limit, ports);
  endtask

  // DR-12 in cells: with emission stalled, a port keeps picking while the cells of its
  // picks are below the limit, so multi-cell frames stop it early
  task automatic test_commit_cells(input breakout_e m, input int unsigned period);
    int unsigned limit;
    start(m, period);
    limit   = commit_limit(m);
    port.up = 8'(ports_of_mode(m));
    for (int unsigned round = 0; round < 6; round++) begin
      int unsigned frames    [NUM_PORTS] [$];
      int unsigned want_picks[NUM_PORTS];
      int unsigned want_cells[NUM_PORTS];

      // Frames per port, the first round by hand
      for (int unsigned p = 0; p < period; p++) begin
        if (round == 0) begin
          case (p % 4)
            0: frames[p] = '{1, 3, 1, 1};
            1: frames[p] = '{6, 1, 1};
            2: frames[p] = '{MAX_PKT_CELLS, MAX_PKT_CELLS};
            default: frames[p] = '{2, 1, 1, 1};
          endcase
        end else begin
          for (int unsigned i = 0; i < 5; i++) begin
            int unsigned size;
            size = $urandom_range(9);
            if (size < 5) begin
              frames[p].push_back($urandom_range(3, 1));
            end else if (size < 8) begin
              frames[p].push_back($urandom_range(8, 4));
            end else begin
              frames[p].push_back($urandom_range(MAX_PKT_CELLS, 9));
            end
          end
        end
        want_picks[p] = 0;
        want_cells[p] = 0;
        for (int unsigned i = 0; i < frames[p].size(); i++) begin
          if (want_cells[p] < limit) begin
            want_picks[p]++;
            want_cells[p] += frames[p][i];
          end
        end
      end

      // Stalled: picks stop at the limit
      clear_stats();
      stall = '1;
      for (int unsigned p = 0; p < period; p++) begin
        for (int unsigned i = 0; i < frames[p].size(); i++) begin
          append_frame(p * NUM_CLASSES + round % NUM_CLASSES, frames[p][i]);
        end
      end
      run(100);
      for (int unsigned p = 0; p < period; p++) begin
        expect_count($sformatf("round %0d, picks of stalled port %0d", round, p),
                     pops[p*NUM_CLASSES+round%NUM_CLASSES], want_picks[p]);
        expect_count($sformatf("round %0d, committed cells of stalled port %0d", round, p),
                     next_committed[p], want_cells[p]);
      end

      // Running again: everything leaves
      stall = '0;
      wait_all_popped(20000);
      wait_egress_empty(20000);
      expect_all_popped();
    end
    $display("commit limit %0d in cells, slots every %0d cycles: ok", limit, period);
  endtask

  // Pause windows of two or three slots on an idle port with jumbo frames in two classes:
  // one frame per window, because a jumbo alone reaches every mode's limit
  task automatic test_pause_window(input breakout_e m);
    int unsigned slots  [6] = '{2, 3, 2, 3, 2, 3};
    int unsigned extra  [6] = '{0, 0, 1, 1, 0, 1};
    int unsigned windows[6];
    int unsigned ports;
    start(m);
    ports = ports_in_mode(m);
    foreach (windows[w]) begin
      windows[w] = slots[w] * ports + extra[w];
    end
    port.up = 8'(ports_of_mode(m));
    rx_pause[NUM_CLASSES-1:0] = '1;
    for (int unsigned i = 0; i < 3; i++) begin
      append_frame(1, MAX_PKT_CELLS);
      append_frame(2, MAX_PKT_CELLS);
    end
    run(20);
    foreach (windows[w]) begin
      int unsigned earlier;
      earlier = pops[1] + pops[2];
      rx_pause[NUM_CLASSES-1:0] = '0;
      run(windows[w]);
      rx_pause[NUM_CLASSES-1:0] = '1;
      run(MAX_PKT_CELLS * ports + 40);
      expect_count($sformatf("frames picked in a window of %0d cycles", windows[w]),
                   pops[1] + pops[2] - earlier, 1);
      wait_egress_empty(1000);
    end
    expect_all_popped();
    $display("pause windows in %0d-port mode: ok", ports);
  endtask

  // Back-to-back single-cell packets on every port: one pop and one cell every cycle
  task automatic test_throughput(input breakout_e m);
    int unsigned ports;
    start(m);
    ports = ports_in_mode(m);
    for (int unsigned p = 0; p < ports; p++) begin
      for (int unsigned c = 0; c < 2; c++) begin
        feed[p*NUM_CLASSES+c*5] = FEED_BACKLOG;
        feed_depth[p*NUM_CLASSES+c*5] = 12;
        cfg.dwrr_weight[p*NUM_CLASSES+c*5] = WEIGHT_W'(c * 40);
      end
    end
    run(300);
    port.up = 8'(ports_of_mode(m));
    run(300);
    clear_stats();
    run(20000);
    expect_count("cycles with a pop", pop_cycles, window_cycles);
    expect_count("cycles with an emitted cell", emit_cycles, window_cycles);
    $display("throughput in %0d-port mode: ok, %0d pops in %0d cycles", ports, pop_cycles,
             window_cycles);
  endtask

  // DWRR shares of backlogged queues
  task automatic test_shares(input string name, input breakout_e m, input int unsigned p,
                             input int unsigned weights[NUM_CLASSES],
                             input int unsigned len[NUM_CLASSES], input int unsigned cycles);
    real weight[NUM_CLASSES];
    real demand[NUM_CLASSES];
    start(m);
    port.up = 8'(ports_of_mode(m));
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      weight[c] = real'(weights[c]);
      demand[c] = (weights[c] != 0) ? 1.0 : 0.0;
      if (weights[c] != 0) begin
        feed[p*NUM_CLASSES+c] = FEED_BACKLOG;
        feed_depth[p*NUM_CLASSES+c] = 12;
        feed_len[p*NUM_CLASSES+c] = len[c];
        cfg.dwrr_weight[p*NUM_CLASSES+c] = WEIGHT_W'(weights[c] - 1);
      end
    end
    run(1000);
    clear_stats();
    run(cycles);
    expect_shares(name, p, weight, demand);
  endtask

  // Queues that empty within a round: 75% offered each, admission holds each to 400 cells
  task automatic test_subround();
    real weight[NUM_CLASSES];
    real demand[NUM_CLASSES];
    start(MODE_2X100G);
    port.up = 8'h03;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      weight[c] = 0.0;
      demand[c] = 0.0;
    end
    weight[0] = 128.0;
    weight[1] = 64.0;
    demand[0] = 0.75;
    demand[1] = 0.75;
    cfg.dwrr_weight[0] = WEIGHT_W'(127);
    cfg.dwrr_weight[1] = WEIGHT_W'(63);
    for (int unsigned q = 0; q < 2; q++) begin
      feed[q] = FEED_RANDOM;
      feed_percent[q] = 75;
      feed_cap[q] = 400;
    end
    run(16000);
    if (drops[0] == 0 || drops[1] == 0) begin
      fail("admission limit never reached");
    end
    clear_stats();
    run(30000);
    expect_shares("75% offered each, 400 cells", 0, weight, demand);
  endtask

  // Reset in mid-traffic, then an append in the first cycle after it
  task automatic test_reset();
    start(MODE_2X100G);
    port.up = 8'h03;
    feed[0] = FEED_BACKLOG;
    feed_depth[0] = 6;
    feed[9] = FEED_BACKLOG;
    feed_depth[9] = 6;
    run(100);
    rst_n   = 1'b0;
    feed[0] = FEED_NONE;
    feed[9] = FEED_NONE;
    run(2);
    clear_stats();
    feed_len[4]  = 256;
    reset_append = 4;
    run(1);
    reset_append = -1;
    rst_n = 1'b1;
    run(30);
    expect_count("appends in the first cycle after reset", appends[4], 1);
    expect_count("pops after reset", pops[4], 1);
    expect_all_popped();
    $display("reset in traffic: ok");
  endtask

  // Strict classes take every slot, highest first, and yield only to pause
  task automatic test_strict();
    int unsigned backlog[4] = '{0, 1, 5, 6};
    start(MODE_2X100G);
    port.up = 8'h03;
    foreach (backlog[i]) begin
      feed[backlog[i]] = FEED_BACKLOG;
      feed_depth[backlog[i]] = 8;
      feed[NUM_CLASSES+backlog[i]] = FEED_BACKLOG;
      feed_depth[NUM_CLASSES+backlog[i]] = 8;
    end
    feed_len[1] = 1024;
    feed_len[6] = 512;
    feed_len[9] = 1024;
    sched_cfg.strict[0] = 8'b0110_0000;
    sched_cfg.strict[1] = 8'b0000_0010;
    commit();
    run(200);

    // Class 6 alone on port 0, class 1 alone on port 1
    clear_stats();
    run(2000);
    expect_count("strict class 5 under class 6", pops[5], 0);
    expect_count("DWRR classes under strict ones", pops[0] + pops[1], 0);
    expect_count("port 1 classes under its strict class 1", pops[8] + pops[13] + pops[14], 0);
    if (bytes[6] < 2000 * 128 * 95 / 100 || bytes[9] < 2000 * 128 * 95 / 100) begin
      fail($sformatf("strict classes short of line rate: %0d and %0d bytes", bytes[6], bytes[9]));
    end

    // A paused strict class hands the port to the next strict class
    rx_pause[6] = 1'b1;
    run(20);
    clear_stats();
    run(2000);
    expect_count("paused strict class 6", pops[6], 0);
    expect_count("DWRR classes under strict class 5", pops[0] + pops[1], 0);
    if (pops[5] < 2000 / 2 * 90 / 100) begin
      fail($sformatf("strict class 5 took only %0d slots", pops[5]));
    end

    // Both strict classes paused: DWRR shares the port
    rx_pause[5] = 1'b1;
    rx_pause[9] = 1'b1;
    run(20);
    clear_stats();
    run(4000);
    expect_count("paused strict classes", pops[5] + pops[6] + pops[9], 0);
    if (bytes[0] == 0 || bytes[1] == 0 || bytes[13] == 0) begin
      fail("DWRR classes not served while the strict classes are paused");
    end

    // Pause lifted: the strict classes take over again
    rx_pause = '0;
    run(20);
    clear_stats();
    run(2000);
    expect_count("DWRR classes after the pause", pops[0] + pops[1] + pops[8] + pops[13], 0);
    expect_count("strict class 5 after the pause", pops[5], 0);
    foreach (backlog[i]) begin
      feed[backlog[i]] = FEED_NONE;
      feed[NUM_CLASSES+backlog[i]] = FEED_NONE;
    end
    wait_all_popped(5000);
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      expect_count($sformatf("packets left in queue %0d", q), lens[q].size(), 0);
    end
    $display("strict priority: ok");
  endtask

  // Guaranteed bytes per period plus the weighted share of the rest, backlogged queues.
  // Each queue is expected to get guar x periods plus (total - all guarantees) x w / sum w.
  task automatic test_guarantee(
      input string name, input breakout_e m, input int unsigned p,
      input int unsigned guar[NUM_CLASSES], input int unsigned weights[NUM_CLASSES],
      input int unsigned len[NUM_CLASSES], input int unsigned period, input int unsigned periods);
    real weight_sum;
    real guar_sum;
    real total;
    start(m);
    port.up = 8'(ports_of_mode(m));
    weight_sum = 0.0;
    guar_sum = 0.0;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if (weights[c] != 0) begin
        feed[p*NUM_CLASSES+c] = FEED_BACKLOG;
        feed_depth[p*NUM_CLASSES+c] = 12;
        feed_len[p*NUM_CLASSES+c] = len[c];
        cfg.dwrr_weight[p*NUM_CLASSES+c] = WEIGHT_W'(weights[c] - 1);
        sched_cfg.guar_bytes[p*NUM_CLASSES+c] = GUAR_W'(guar[c]);
        weight_sum += real'(weights[c]);
        guar_sum += real'(guar[c]) * real'(periods);
      end
    end
    sched_cfg.guar_period[p] = PERIOD_W'(period);
    commit();
    run(2 * period);

    // The window starts with a period, by a commit of the same settings
    commit();
    clear_stats();
    run(period * periods - 1);
    total = 0.0;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      total += real'(bytes[p*NUM_CLASSES+c]);
    end
    if (total <= guar_sum) begin
      fail($sformatf("%s: %0.0f bytes sent, below the guarantees", name, total));
    end
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if (weights[c] != 0) begin
        real want;
        real got;
        want = (real'(guar[c]) * real'(periods) + (total - guar_sum) * real'(weights[c]) / weight_sum)
               / total;
        got = real'(bytes[p*NUM_CLASSES+c]) / total;
        $display("%s: class %0d share %0.4f, expected %0.4f (%0d guaranteed, %0d DWRR pops)", name,
                 c, got, want, tier_pops[p*NUM_CLASSES+c][TIER_GUAR],
                 tier_pops[p*NUM_CLASSES+c][TIER_DWRR]);
        if (got > want + 0.02 || got < want - 0.02) begin
          fail($sformatf("%s: class %0d share %0.4f, expected %0.4f", name, c, got, want));
        end
      end
    end
  endtask

  // Bytes of a shaped queue or port in a window, against the bucket rate from the settings.
  // The first window starts at the commit that fills the bucket and checks BURST plus
  // RATE x T / 65536 within one maximum packet, the second the rate alone within 1%
  // plus two packets.
  task automatic check_rate(input string name, input int unsigned got, input int unsigned burst,
                            input int unsigned rate, input int unsigned cycles,
                            input int unsigned len, input logic with_burst);
    real want;
    real slack;
    want = real'(rate) * real'(cycles) / RATE_UNIT;
    if (with_burst) begin
      want += real'(burst);
      slack = real'(MAX_PKT_BYTES);
    end else begin
      slack = want * 0.01 + 2.0 * real'(len);
    end
    $display("%s: %0d bytes in %0d cycles, expected %0.1f, within %0.1f", name, got, cycles, want,
             slack);
    if (real'(got) > want + slack || real'(got) < want - slack) begin
      fail($sformatf("%s: %0d bytes, expected %0.1f within %0.1f", name, got, want, slack));
    end
  endtask

  function automatic int unsigned port_bytes(input int unsigned p);
    int unsigned total;
    total = 0;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      total += bytes[p*NUM_CLASSES+c];
    end
    return total;
  endfunction

  // A shaped queue beside an unshaped one of its port, which takes the rest
  task automatic test_queue_shaper(input int unsigned rate, input int unsigned burst,
                                   input int unsigned len, input int unsigned first,
                                   input int unsigned cycles);
    string name;
    name = $sformatf("queue shaper, RATE %0d, BURST %0d, %0d bytes", rate, burst, len);
    start(MODE_2X100G);
    port.up = 8'h03;
    feed[3] = FEED_BACKLOG;
    feed_depth[3] = 8;
    feed_len[3] = len;
    feed[4] = FEED_BACKLOG;
    feed_depth[4] = 8;
    run(100);
    sched_cfg.q_rate[3]  = RATE_W'(rate);
    sched_cfg.q_burst[3] = BURST_W'(burst);
    commit();
    clear_stats();
    run(first);
    check_rate({name, ", from the commit"}, bytes[3], burst, rate, first, len, 1'b1);
    clear_stats();
    run(cycles);
    check_rate(name, bytes[3], burst, rate, cycles, len, 1'b0);
    if (pops[4] < cycles / 4) begin
      fail($sformatf("%s: unshaped queue of the port took only %0d slots", name, pops[4]));
    end
  endtask

  // A shaped port with three backlogged queues of different lengths
  task automatic test_port_shaper(input int unsigned rate, input int unsigned burst,
                                  input int unsigned len, input int unsigned first,
                                  input int unsigned cycles);
    string name;
    name =
        $sformatf("port shaper, RATE %0d, BURST %0d, %0d to %0d bytes", rate, burst, len, 4 * len);
    start(MODE_4X50G);
    port.up = 8'h0f;
    for (int unsigned c = 0; c < 3; c++) begin
      feed[NUM_CLASSES+c*2] = FEED_BACKLOG;
      feed_depth[NUM_CLASSES+c*2] = 8;
      feed_len[NUM_CLASSES+c*2] = len << c;
    end
    feed[2*NUM_CLASSES] = FEED_BACKLOG;
    feed_depth[2*NUM_CLASSES] = 8;
    run(100);
    sched_cfg.p_rate[1]  = RATE_W'(rate);
    sched_cfg.p_burst[1] = BURST_W'(burst);
    commit();
    clear_stats();
    run(first);
    check_rate({name, ", from the commit"}, port_bytes(1), burst, rate, first, 4 * len, 1'b1);
    clear_stats();
    run(cycles);
    check_rate(name, port_bytes(1), burst, rate, cycles, 4 * len, 1'b0);
    // A DWRR round of the three queues is three quanta, and a queue that was not yet
    // backlogged when its port stepped to a sub-round waits for the next round
    if (port_bytes(
            1
        ) > 3 * 3 * MIN_QUANTUM_BYTES && (bytes[NUM_CLASSES] == 0 || bytes[NUM_CLASSES+2] == 0 ||
                                          bytes[NUM_CLASSES+4] == 0)) begin
      fail($sformatf(
           "%s: a queue of the shaped port was never served (%0d, %0d, %0d bytes)",
           name,
           bytes[NUM_CLASSES],
           bytes[NUM_CLASSES+2],
           bytes[NUM_CLASSES+4]
           ));
    end
    if (pops[2*NUM_CLASSES] < cycles / 4 * 90 / 100) begin
      fail($sformatf("%s: unshaped port took only %0d slots", name, pops[2*NUM_CLASSES]));
    end
  endtask

  // Aging pops: due bits driven at random on queues picked at line rate, so many are stale,
  // then steady due bits on a paused queue, a shaped queue, a down port, and next to a flush
  task automatic test_aging();
    int unsigned line_picks;
    start(MODE_2X100G);
    port.up = 8'h01;
    for (int unsigned c = 0; c < 4; c++) begin
      feed[c] = FEED_BACKLOG;
      feed_depth[c] = 4;
    end
    run(100);
    clear_stats();
    for (int unsigned i = 0; i < 8000; i++) begin
      logic [NUM_QUEUES-1:0] due;
      due = '0;
      for (int unsigned c = 0; c < 4; c++) begin
        due[c] = $urandom_range(99) < 40;
      end
      age.due = due;
      @(negedge clk);
    end
    age.due = '0;
    if (age_pops[0] + age_pops[1] + age_pops[2] + age_pops[3] < 200) begin
      fail($sformatf(
           "only %0d aging pops with stale due bits",
           age_pops[0] + age_pops[1] + age_pops[2] + age_pops[3]
           ));
    end
    $display("aging with stale due bits: %0d aging pops, %0d picks",
             age_pops[0] + age_pops[1] + age_pops[2] + age_pops[3], pop_cycles);
    for (int unsigned c = 0; c < 4; c++) begin
      feed[c] = FEED_NONE;
    end
    wait_all_popped(2000);

    // Paused queue with a due head: one aging pop in eight slots
    clear_stats();
    rx_pause[5] = 1'b1;
    add_packets(5, 20, 256);
    run(30);
    age.due[5] = 1'b1;
    run(8 * 2 * 20 + 8);
    age.due[5] = 1'b0;
    expect_count("aging pops of a paused queue", age_pops[5], 20);
    expect_count("picks of a paused queue", pops[5] - age_pops[5], 0);
    rx_pause[5] = 1'b0;

    // Shaped queue whose bucket is negative
    clear_stats();
    sched_cfg.q_rate[6]  = RATE_W'(1);
    sched_cfg.q_burst[6] = BURST_W'(1);
    commit();
    add_packets(6, 5, 2000);
    run(60);
    expect_count("picks of a queue shaped to a trickle", pops[6], 1);
    age.due[6] = 1'b1;
    run(8 * 2 * 4 + 8);
    age.due[6] = 1'b0;
    expect_count("aging pops of a shaped queue", age_pops[6], 4);

    // Down port: every slot is open to aging, a lone queue every other slot
    clear_stats();
    add_packets(9, 10, 256);
    run(30);
    age.due[9] = 1'b1;
    run(2 * 2 * 10 + 8);
    age.due[9] = 1'b0;
    expect_count("aging pops on a down port", age_pops[9], 10);

    // Flush and aging share the one-in-eight spacing of an up port
    clear_stats();
    feed[0] = FEED_BACKLOG;
    feed_depth[0] = 8;
    rx_pause[2] = 1'b1;
    rx_pause[3] = 1'b1;
    add_packets(2, 10, 256);
    add_packets(3, 10, 256);
    run(30);
    line_picks = pops[0];
    egress.drain[2] = 1'b1;
    age.due[3] = 1'b1;
    run(8 * 2 * 20 + 16);
    egress.drain[2] = 1'b0;
    age.due[3] = 1'b0;
    rx_pause = '0;
    expect_count("maintenance pops beside aging", maint_pops[2], 10);
    expect_count("aging pops beside a flush", age_pops[3], 10);
    if (pops[0] - line_picks < 8 * 20 * 7 / 8 - 10) begin
      fail($sformatf(
           "line-rate queue took only %0d slots beside a flush and aging", pops[0] - line_picks));
    end
    feed[0] = FEED_NONE;
    wait_all_popped(2000);
    expect_all_popped();
    $display("aging: ok");
  endtask

  // Picks of one tier on one port, each of the class that follows the last one picked
  task automatic expect_rotation(input string name, input int unsigned p, input tier_e tier,
                                 input int unsigned classes[3], input int unsigned picks);
    int unsigned order[$];
    for (int unsigned i = 0; i < picked_class[p].size(); i++) begin
      if (picked_tier[p][i] == tier) order.push_back(picked_class[p][i]);
    end
    if (order.size() < picks) begin
      fail($sformatf("%s: %0d picks of port %0d, expected %0d or more", name, order.size(), p, picks
           ));
    end
    for (int unsigned i = 1; i < picks; i++) begin
      int want;
      want = -1;
      foreach (classes[c]) begin
        if (classes[c] == order[i-1]) want = int'(classes[(c+1)%3]);
      end
      if (want < 0 || order[i] != want) begin
        fail($sformatf(
             "%s: pick %0d of port %0d is class %0d after class %0d, expected class %0d",
             name,
             i,
             p,
             order[i],
             order[i-1],
             want
             ));
      end
    end
  endtask

  // Three equal backlogged queues of a port, all with credit, are served in turn: port 0
  // by DWRR and port 1 by its guarantees
  task automatic test_round_robin();
    int unsigned dwrr_classes[3] = '{0, 3, 5};
    int unsigned guar_classes[3] = '{1, 2, 6};
    start(MODE_2X100G);
    foreach (dwrr_classes[i]) begin
      feed[dwrr_classes[i]] = FEED_BACKLOG;
      feed_depth[dwrr_classes[i]] = 8;
      feed[NUM_CLASSES+guar_classes[i]] = FEED_BACKLOG;
      feed_depth[NUM_CLASSES+guar_classes[i]] = 8;
      sched_cfg.guar_bytes[NUM_CLASSES+guar_classes[i]] = GUAR_W'(100000);
    end
    commit();
    run(100);
    log_picks = 1'b1;
    port.up   = 8'h03;
    run(400);
    log_picks = 1'b0;
    expect_rotation("DWRR queues", 0, TIER_DWRR, dwrr_classes, 48);
    expect_rotation("guaranteed queues", 1, TIER_GUAR, guar_classes, 48);
    foreach (dwrr_classes[i]) begin
      feed[dwrr_classes[i]] = FEED_NONE;
      feed[NUM_CLASSES+guar_classes[i]] = FEED_NONE;
    end
    wait_all_popped(5000);
    expect_all_popped();
    $display("round robin: ok");
  endtask

  // A queue left with a deficit of one byte still has credit. Class 0 sends frames of
  // (quantum - 1) / 7 bytes beside class 1 with single cells, both of weight 128, so after
  // seven frames class 0 keeps one byte and its eighth frame goes in the same sub-round,
  // long before class 1 spends its quantum. In 8x25G a port's slots are eight cycles apart
  // and every length is charged before the port's next pick, so no pick overruns.
  task automatic test_deficit_boundary();
    int unsigned len;
    int unsigned waited;
    start(MODE_8X25G);
    len = (MIN_QUANTUM_BYTES - 1) / 7;
    if (7 * len != MIN_QUANTUM_BYTES - 1) fail("frame length does not leave one byte");
    cfg.dwrr_weight[0] = WEIGHT_W'(127);
    cfg.dwrr_weight[1] = WEIGHT_W'(127);
    add_packets(0, 8, len);
    feed[1] = FEED_BACKLOG;
    feed_depth[1] = 8;
    run(40);
    port.up = 8'h01;
    waited  = 0;
    while (pops[1] < 24 && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    expect_count("picks of class 1", pops[1], 24);
    expect_count("frames of class 0 by the 24th pick of class 1", pops[0], 8);
    feed[1] = FEED_NONE;
    wait_all_popped(5000);
    expect_all_popped();
    $display("one-byte deficit: ok");
  endtask

  localparam int unsigned WEIGHTS_128_64[NUM_CLASSES] = '{128, 64, 0, 0, 0, 0, 0, 0};
  localparam int unsigned WEIGHTS_3_1[NUM_CLASSES] = '{0, 3, 0, 0, 0, 0, 1, 0};
  localparam int unsigned WEIGHTS_1_2_4_8[NUM_CLASSES] = '{1, 2, 4, 8, 0, 0, 0, 0};
  localparam int unsigned LENS_CELL[NUM_CLASSES] = '{256, 256, 256, 256, 256, 256, 256, 256};
  localparam int unsigned LENS_MIXED[NUM_CLASSES] = '{0, 1024, 0, 0, 0, 0, 300, 0};
  localparam int unsigned GUAR_A[NUM_CLASSES] = '{153600, 0, 51200, 0, 0, 0, 0, 0};
  localparam int unsigned WEIGHTS_A[NUM_CLASSES] = '{1, 3, 2, 0, 0, 0, 0, 0};
  localparam int unsigned LENS_A[NUM_CLASSES] = '{512, 256, 1024, 0, 0, 0, 0, 0};
  localparam int unsigned GUAR_B[NUM_CLASSES] = '{0, 0, 0, 96000, 0, 0, 0, 38400};
  localparam int unsigned WEIGHTS_B[NUM_CLASSES] = '{0, 0, 0, 4, 0, 1, 0, 8};
  localparam int unsigned LENS_B[NUM_CLASSES] = '{0, 0, 0, 1500, 0, 300, 0, 64};

  initial begin
    done = 1'b0;
    test_single();
    test_random_appends();
    test_maintenance();
    test_down_and_pause();
    test_reset();
    test_commit_limit(MODE_2X100G);
    test_commit_limit(MODE_4X50G);
    if (LANES == 1) test_commit_limit(MODE_8X25G);
    test_pause_window(MODE_2X100G);
    test_pause_window(MODE_4X50G);
    if (LANES == 1) test_pause_window(MODE_8X25G);
    test_commit_cells(MODE_2X100G, 2);
    test_commit_cells(MODE_4X50G, 4);
    if (LANES == 1) test_commit_cells(MODE_8X25G, 8);
    // Slots three cycles apart, so the port's previous pick is answered one cycle early
    test_commit_cells(MODE_4X50G, 3);
    test_throughput(MODE_2X100G);
    test_throughput(MODE_4X50G);
    if (LANES == 1) test_throughput(MODE_8X25G);
    test_shares("weights 128:64", MODE_2X100G, 0, WEIGHTS_128_64, LENS_CELL, 30000);
    test_shares("weights 3:1, 1024 and 300 bytes", MODE_4X50G, 2, WEIGHTS_3_1, LENS_MIXED, 60000);
    test_shares("weights 1:2:4:8", MODE_2X100G, 1, WEIGHTS_1_2_4_8, LENS_CELL, 30000);
    test_subround();
    test_strict();
    test_guarantee("guarantees 30% and 10%, weights 1:3:2", MODE_2X100G, 0, GUAR_A, WEIGHTS_A,
                   LENS_A, 4000, 15);
    test_guarantee("guarantees 25% and 10%, weights 4:1:8", MODE_4X50G, 2, GUAR_B, WEIGHTS_B,
                   LENS_B, 6000, 12);
    test_queue_shaper(213, 1, 1, 2000, 400000);
    test_queue_shaper(2133, 64, 16, 2000, 400000);
    test_queue_shaper(213333, 18432, 256, 4000, 100000);
    test_queue_shaper(2133333, 40000, 1024, 4000, 50000);
    test_port_shaper(4267, 64, 8, 2000, 300000);
    test_port_shaper(426667, 18432, 256, 4000, 100000);
    test_aging();
    test_round_robin();
    if (LANES == 1) test_deficit_boundary();
    done = 1'b1;
  end

endmodule
