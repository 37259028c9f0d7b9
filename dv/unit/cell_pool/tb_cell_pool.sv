// Cell pointer manager against an ownership model
module tb_cell_pool;
  import ltm_pkg::*;

  localparam int unsigned TAG_SPACE = 1 << TAG_W;
  localparam int MAX_REPLICAS = 1 << RCOUNT_W;
  localparam int unsigned REL_PORTS = 2 * LANES;

  // Ports of a lane in directed sends
  localparam int PORT_EGRESS = 0;
  localparam int PORT_DROP = 1;
  localparam int PORT_MAINT = 2;

  // Cycles for a release to reach the free list and the status to follow
  localparam int unsigned SETTLE = 16;

  // Free cells the model may count that are still in the release pipeline
  localparam int unsigned RATE_MARGIN = 32;

  // The sweep writes one count per cycle, plus a few cycles of pipeline
  localparam int unsigned INIT_SLACK = 16;

  // A stuck handshake ends the test instead of hanging it
  localparam longint CYCLE_LIMIT = 64'd20 * NUM_CELLS + 64'd200000;

  // Sizes of the directed tests
  localparam int MCAST_CELLS = 5;
  localparam int SHARE_CYCLES = 800;
  localparam int DR2_ROUNDS = (NUM_CELLS >= 8192) ? 400 : NUM_CELLS / 16;

  typedef struct packed {
    cell_t ptr;
    tag_t  tag;
    logic  charged;
  } release_t;

  typedef enum int unsigned {
    FATE_EGRESS,
    FATE_DROP,
    FATE_DROP_MCAST,
    FATE_MAINT,
    FATE_MAINT_UNCHARGED,
    FATE_MCAST,
    FATE_MANUAL
  } fate_e;

  localparam int unsigned NUM_FATES = 6;

  logic                 clk;
  logic                 rst_n;
  logic     [LANES-1:0] alloc_valid;
  logic     [LANES-1:0] alloc_ready;
  cell_t    [LANES-1:0] alloc_cell;
  logic     [LANES-1:0] rel_valid;
  cell_t    [LANES-1:0] rel_cell;
  tag_t     [LANES-1:0] rel_tag;

  // Internal release channels, driven and read through flat arrays
  logic     [LANES-1:0] drop_valid;
  release_t [LANES-1:0] drop_entry;
  logic     [LANES-1:0] drop_ready;
  logic     [LANES-1:0] maint_valid;
  release_t [LANES-1:0] maint_entry;
  logic     [LANES-1:0] maint_ready;
  logic     [LANES-1:0] maint_hold;

  ltm_release_if drop_rel[LANES] ();
  ltm_release_if maint_rel[HALVES] ();
  ltm_discharge_if discharge ();
  ltm_cfg_if cfg ();

  for (genvar lane = 0; lane < LANES; lane++) begin : g_channel
    assign drop_rel[lane].valid = drop_valid[lane];
    assign drop_rel[lane].ptr = drop_entry[lane].ptr;
    assign drop_rel[lane].tag = drop_entry[lane].tag;
    assign drop_rel[lane].charged = drop_entry[lane].charged;
    assign drop_ready[lane] = drop_rel[lane].ready;
    assign maint_rel[lane].valid = maint_valid[lane];
    assign maint_rel[lane].ptr = maint_entry[lane].ptr;
    assign maint_rel[lane].tag = maint_entry[lane].tag;
    assign maint_rel[lane].charged = maint_entry[lane].charged;
    assign maint_ready[lane] = maint_rel[lane].ready;
    assign maint_hold[lane] = maint_rel[lane].mcast_hold;
  end

  ltm_cell_pool u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_valid(alloc_valid),
      .alloc_ready(alloc_ready),
      .alloc_cell (alloc_cell),
      .rel_valid  (rel_valid),
      .rel_cell   (rel_cell),
      .rel_tag    (rel_tag),
      .drop_rel   (drop_rel),
      .maint_rel  (maint_rel),
      .discharge  (discharge.pool),
      .cfg        (cfg.pool)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Ownership model
  int unsigned             releases_left    [NUM_CELLS];
  tag_t                    cell_tag         [NUM_CELLS];
  int                      owned_count;
  int                      due_unicast      [REL_PORTS] [TAG_SPACE];
  int                      due_mcast        [TAG_SPACE];
  int                      due_total;
  cell_t                   stale            [        $];

  // Releases waiting to be sent, and cells kept for directed tests
  release_t                egress_pending   [        $];
  release_t                drop_pending     [        $];
  release_t                maint_pending    [        $];
  cell_t                   manual           [        $];

  // Traffic knobs, percent per cycle and weights of the fate of a new cell
  int                      alloc_pct;
  int                      egress_pct;
  int                      drop_pct;
  int                      maint_pct;
  int                      fate_weight      [NUM_FATES];
  int                      mcast_egress_pct;
  bit                      fate_manual;
  int                      manual_releases;
  tag_t                    manual_tag;
  bit                      check_rate;
  logic                    init_before;

  // Inputs for the next cycle and the ones applied in this cycle, per lane
  logic                    next_rst_n;
  logic        [LANES-1:0] next_alloc_ready;
  logic        [LANES-1:0] next_rel_valid;
  release_t    [LANES-1:0] next_rel;
  logic        [LANES-1:0] next_drop_valid;
  release_t    [LANES-1:0] next_drop;
  logic        [LANES-1:0] next_maint_valid;
  release_t    [LANES-1:0] next_maint;
  logic                    cur_rst_n;
  logic        [LANES-1:0] cur_alloc_ready;
  logic        [LANES-1:0] cur_rel_valid;
  release_t    [LANES-1:0] cur_rel;
  logic        [LANES-1:0] cur_drop_valid;
  release_t    [LANES-1:0] cur_drop;
  logic        [LANES-1:0] cur_maint_valid;
  release_t    [LANES-1:0] cur_maint;
  logic        [LANES-1:0] drop_taken;
  logic        [LANES-1:0] maint_taken;
  int                      lane_allocations [    LANES];

  // Statistics
  longint                  cycles;
  int                      early_sent;
  int                      early_seen;
  int                      allocations;
  int                      frees;
  int                      mcast_frees;
  int                      drop_waits;
  int                      maint_takes;
  int                      releases_sent    [        3];

  function automatic void fail(input string message);
    $display("FAIL tb_cell_pool cycle %0d: %s", cycles, message);
    $fatal(1, "tb_cell_pool: %s", message);
  endfunction

  function automatic tag_t random_tag(input bit mcast, input int replicas);
    tag_t tag;
    tag.mcast = mcast;
    tag.rcount_m1 = mcast ? RCOUNT_W'(replicas - 1) : RCOUNT_W'($urandom_range(0, 7));
    tag.src_port = PORT_W'($urandom_range(0, NUM_PORTS - 1));
    tag.pri = PRI_W'($urandom_range(0, NUM_PRIS - 1));
    tag.resv = mcast ? 1'b0 : 1'(($urandom_range(0, 3)) == 0);
    return tag;
  endfunction

  function automatic release_t make_release(input cell_t ptr, input tag_t tag, input logic charged);
    release_t entry;
    entry.ptr = ptr;
    entry.tag = tag;
    entry.charged = charged;
    return entry;
  endfunction

  function automatic release_t take(ref release_t queue[$]);
    int unsigned index;
    release_t entry;
    index = $urandom_range(0, queue.size() - 1);
    entry = queue[index];
    queue[index] = queue[queue.size()-1];
    void'(queue.pop_back());
    return entry;
  endfunction

  function automatic fate_e pick_fate();
    int total;
    int draw;
    if (fate_manual) begin
      return FATE_MANUAL;
    end
    total = 0;
    for (int fate = 0; fate < NUM_FATES; fate++) begin
      total += fate_weight[fate];
    end
    draw = $urandom_range(0, total - 1);
    for (int fate = 0; fate < NUM_FATES; fate++) begin
      if (draw < fate_weight[fate]) begin
        return fate_e'(fate);
      end
      draw -= fate_weight[fate];
    end
    return FATE_EGRESS;
  endfunction

  // A new cell gets its planned releases
  function automatic void take_cell(input cell_t ptr);
    fate_e fate;
    int    replicas;
    tag_t  tag;
    if (releases_left[ptr] != 0) begin
      fail($sformatf("cell %0d handed out while still owned", ptr));
    end
    owned_count++;
    allocations++;
    fate = pick_fate();
    case (fate)
      FATE_EGRESS: begin
        tag = random_tag(1'b0, 1);
        releases_left[ptr] = 1;
        egress_pending.push_back(make_release(ptr, tag, 1'b1));
      end
      FATE_DROP: begin
        tag = random_tag(1'b0, 1);
        releases_left[ptr] = 1;
        drop_pending.push_back(make_release(ptr, tag, 1'b0));
      end
      FATE_DROP_MCAST: begin
        tag = random_tag(1'b1, $urandom_range(2, MAX_REPLICAS));
        releases_left[ptr] = 1;
        drop_pending.push_back(make_release(ptr, tag, 1'b0));
      end
      FATE_MAINT: begin
        tag = random_tag(1'b0, 1);
        releases_left[ptr] = 1;
        maint_pending.push_back(make_release(ptr, tag, 1'b1));
      end
      FATE_MAINT_UNCHARGED: begin
        tag = random_tag($urandom_range(0, 1) == 1, $urandom_range(2, MAX_REPLICAS));
        releases_left[ptr] = 1;
        maint_pending.push_back(make_release(ptr, tag, 1'b0));
      end
      FATE_MCAST: begin
        replicas = $urandom_range(2, MAX_REPLICAS);
        tag = random_tag(1'b1, replicas);
        releases_left[ptr] = replicas;
        for (int replica = 0; replica < replicas; replica++) begin
          if ($urandom_range(0, 99) < mcast_egress_pct) begin
            egress_pending.push_back(make_release(ptr, tag, 1'b1));
          end else begin
            maint_pending.push_back(make_release(ptr, tag, 1'b1));
          end
        end
      end
      default: begin
        tag = manual_tag;
        releases_left[ptr] = manual_releases;
        manual.push_back(ptr);
      end
    endcase
    cell_tag[ptr] = tag;
  endfunction

  // Slot of the discharge: egress lane l in slot l, internal port i in slot LANES + i
  function automatic void model_release(input int unsigned slot, input release_t entry);
    if (releases_left[entry.ptr] == 0) begin
      fail($sformatf("testbench released cell %0d that it does not own", entry.ptr));
    end
    releases_left[entry.ptr]--;
    if (releases_left[entry.ptr] == 0) begin
      owned_count--;
      frees++;
      if (entry.charged) begin
        due_total++;
        if (entry.tag.mcast) begin
          due_mcast[entry.tag]++;
        end else begin
          due_unicast[slot][entry.tag]++;
        end
      end
    end
  endfunction

  // A reset voids every pointer held outside the pool
  function automatic void void_model();
    for (int unsigned ptr = 0; ptr < NUM_CELLS; ptr++) begin
      if (releases_left[ptr] != 0) begin
        stale.push_back(cell_t'(ptr));
      end
      releases_left[ptr] = 0;
    end
    for (int unsigned tag = 0; tag < TAG_SPACE; tag++) begin
      for (int unsigned slot = 0; slot < REL_PORTS; slot++) begin
        due_unicast[slot][tag] = 0;
      end
      due_mcast[tag] = 0;
    end
    owned_count = 0;
    due_total   = 0;
    egress_pending.delete();
    drop_pending.delete();
    maint_pending.delete();
    manual.delete();
    early_sent = 0;
    early_seen = 0;
  endfunction

  function automatic void observe_discharge(input int unsigned slot);
    tag_t tag;
    tag = discharge.tag[slot];
    if (tag.mcast) begin
      if (due_mcast[tag] == 0) begin
        fail($sformatf("unexpected discharge of multicast tag %h in slot %0d", tag, slot));
      end
      due_mcast[tag]--;
      mcast_frees++;
    end else begin
      if (due_unicast[slot][tag] == 0) begin
        fail($sformatf("unexpected discharge of tag %h in slot %0d", tag, slot));
      end
      due_unicast[slot][tag]--;
    end
    due_total--;
  endfunction

  // Outputs of the cycle, sampled after the inputs have settled
  function automatic void observe();
    drop_taken  = '0;
    maint_taken = '0;
    if (!cur_rst_n) begin
      if (alloc_valid != '0 || drop_ready != '0 || maint_ready != '0) begin
        fail("a port takes a transfer in reset");
      end
      init_before = 1'b0;
      void_model();
      return;
    end

    if (alloc_valid != '0 && !cfg.init_done) begin
      fail("alloc_valid before init_done");
    end
    if (!cfg.init_done && (drop_ready != '0 || maint_ready != '0)) begin
      fail("internal release taken before init_done");
    end
    if (cfg.pool_empty !== (cfg.init_done && alloc_valid == '0)) begin
      fail("pool_empty disagrees with alloc_valid");
    end
    if (maint_hold != '0 && maint_hold != '1) begin
      fail("multicast hold differs between the halves");
    end

    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (cur_alloc_ready[lane] && alloc_valid[lane]) begin
        take_cell(alloc_cell[lane]);
        lane_allocations[lane]++;
      end
    end
    // Two streams offer from registers that first fill in the cycle after init_done
    if (check_rate && cfg.init_done && (LANES == 1 || init_before) && alloc_valid == '0
        && NUM_CELLS - owned_count > RATE_MARGIN) begin
      fail($sformatf("no allocation with %0d free cells", NUM_CELLS - owned_count));
    end

    // A reset counter counts cycles with an early release, not releases
    if (cur_rel_valid != '0 && !cfg.init_done) begin
      early_sent++;
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (cur_rel_valid[lane] && cfg.init_done) begin
        model_release(lane, cur_rel[lane]);
        releases_sent[0]++;
      end
      if (cur_drop_valid[lane] && drop_ready[lane]) begin
        drop_taken[lane] = 1'b1;
        model_release(LANES + lane, cur_drop[lane]);
        releases_sent[1]++;
      end
      if (cur_drop_valid[lane] && !drop_ready[lane]) begin
        drop_waits++;
      end
      if (cur_maint_valid[lane] && maint_ready[lane]) begin
        maint_taken[lane] = 1'b1;
        model_release(LANES + lane, cur_maint[lane]);
        releases_sent[2]++;
        maint_takes++;
      end
    end

    for (int unsigned slot = 0; slot < REL_PORTS; slot++) begin
      if (discharge.valid[slot]) begin
        observe_discharge(slot);
      end
    end
    if (cfg.rel_early) begin
      early_seen++;
    end
    init_before = cfg.init_done;
  endfunction

  // Inputs of the next cycle from the knobs, internal releases held until taken
  function automatic void plan();
    next_rst_n = 1'b1;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      next_alloc_ready[lane] = ($urandom_range(0, 99) < alloc_pct);

      next_rel_valid[lane]   = 1'b0;
      if (egress_pending.size() != 0 && $urandom_range(0, 99) < egress_pct) begin
        next_rel_valid[lane] = 1'b1;
        next_rel[lane] = take(egress_pending);
      end

      if (cur_drop_valid[lane] && !drop_taken[lane]) begin
        next_drop_valid[lane] = 1'b1;
        next_drop[lane] = cur_drop[lane];
      end else begin
        next_drop_valid[lane] = 1'b0;
        if (drop_pending.size() != 0 && $urandom_range(0, 99) < drop_pct) begin
          next_drop_valid[lane] = 1'b1;
          next_drop[lane] = take(drop_pending);
        end
      end

      if (cur_maint_valid[lane] && !maint_taken[lane]) begin
        next_maint_valid[lane] = 1'b1;
        next_maint[lane] = cur_maint[lane];
      end else begin
        next_maint_valid[lane] = 1'b0;
        if (maint_pending.size() != 0 && $urandom_range(0, 99) < maint_pct) begin
          next_maint_valid[lane] = 1'b1;
          next_maint[lane] = take(maint_pending);
        end
      end
    end
  endfunction

  // One clock: apply inputs at the falling edge, observe, plan the next cycle
  task automatic cycle();
    @(negedge clk);
    rst_n = next_rst_n;
    alloc_ready = next_alloc_ready;
    rel_valid = next_rel_valid;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      rel_cell[lane] = next_rel[lane].ptr;
      rel_tag[lane]  = next_rel[lane].tag;
    end
    drop_valid = next_drop_valid;
    drop_entry = next_drop;
    maint_valid = next_maint_valid;
    maint_entry = next_maint;
    cur_rst_n = next_rst_n;
    cur_alloc_ready = next_alloc_ready;
    cur_rel_valid = next_rel_valid;
    cur_rel = next_rel;
    cur_drop_valid = next_drop_valid;
    cur_drop = next_drop;
    cur_maint_valid = next_maint_valid;
    cur_maint = next_maint;
    #2;
    observe();
    plan();
    cycles++;
    if (cycles > CYCLE_LIMIT) begin
      fail("cycle limit reached, a release or allocation is stuck");
    end
  endtask

  task automatic run(input int count);
    repeat (count) cycle();
  endtask

  task automatic set_traffic(input int alloc, input int egress, input int drop, input int maint);
    alloc_pct  = alloc;
    egress_pct = egress;
    drop_pct   = drop;
    maint_pct  = maint;
  endtask

  task automatic set_fates(input int egress, input int drop, input int drop_mcast, input int maint,
                           input int maint_uncharged, input int mcast);
    fate_weight[FATE_EGRESS] = egress;
    fate_weight[FATE_DROP] = drop;
    fate_weight[FATE_DROP_MCAST] = drop_mcast;
    fate_weight[FATE_MAINT] = maint;
    fate_weight[FATE_MAINT_UNCHARGED] = maint_uncharged;
    fate_weight[FATE_MCAST] = mcast;
    fate_manual = 1'b0;
  endtask

  // Stop the sources, send what is already planned and let every release
  // reach the free list
  task automatic settle();
    set_traffic(0, 0, 0, 0);
    while (next_alloc_ready != '0 || next_rel_valid != '0 || next_drop_valid != '0
           || next_maint_valid != '0) begin
      cycle();
    end
    run(SETTLE);
  endtask

  task automatic check_quiet(input string where);
    settle();
    if (cfg.free_count != occ_t'(NUM_CELLS - owned_count)) begin
      fail($sformatf("%s: free_count %0d, %0d cells owned", where, cfg.free_count, owned_count));
    end
    if (due_total != 0) begin
      fail($sformatf("%s: %0d discharges missing", where, due_total));
    end
  endtask

  // Reset, optionally in the middle of traffic, and the first cycles after it
  task automatic reset_pool(input int cycles_low);
    int unsigned since_reset;
    bit early_slot;
    next_rst_n = 1'b0;
    for (int index = 0; index < cycles_low; index++) begin
      cycle();
      next_rst_n = 1'b0;
    end
    set_traffic(0, 0, 0, 0);

    // Every port is accessed in the first cycle after reset, with pointers
    // from before it where there are any
    next_rst_n = 1'b1;
    next_alloc_ready = '1;
    next_rel_valid = '1;
    next_drop_valid = '1;
    next_maint_valid = '1;
    for (int lane = 0; lane < LANES; lane++) begin
      next_rel[lane] =
          make_release(stale.size() > 3 * lane ? stale[3*lane] : '0, random_tag(1'b0, 1), 1'b1);
      next_drop[lane] = make_release(stale.size() > 3 * lane + 1 ? stale[3*lane+1] : '0,
                                     random_tag(1'b0, 1), 1'b0);
      next_maint[lane] = make_release(stale.size() > 3 * lane + 2 ? stale[3*lane+2] : '0,
                                      random_tag(1'b1, 3), 1'b1);
    end
    cycle();
    if (drop_taken != '0 || maint_taken != '0 || early_sent != 1) begin
      fail("first cycle after reset");
    end

    // Pre-reset pointers keep coming back until shortly before the sweep ends
    since_reset = 1;
    fate_manual = 1'b1;
    manual_releases = 1;
    manual_tag = random_tag(1'b0, 1);
    while (!cfg.init_done) begin
      next_alloc_ready = 1'b1;
      next_drop_valid = '0;
      next_maint_valid = '0;
      next_rel_valid = '0;
      early_slot = since_reset < 64 || $urandom_range(0, 3) == 0;
      if (stale.size() != 0 && since_reset + INIT_SLACK < NUM_CELLS && early_slot) begin
        next_rel_valid[0] = 1'b1;
        next_rel[0] = make_release(stale[$urandom_range(0, stale.size()-1)],
                                   random_tag($urandom_range(0, 1) == 1, 2), 1'b1);
      end
      cycle();
      since_reset++;
      if (since_reset > NUM_CELLS + INIT_SLACK) begin
        fail("init_done late");
      end
    end
    if (since_reset < NUM_CELLS) begin
      fail($sformatf("init_done after %0d cycles, before the sweep can have ended", since_reset));
    end
    stale.delete();

    // Two streams offer from their registers, one cycle after the sweep
    if (LANES > 1) begin
      next_alloc_ready = 1'b1;
      cycle();
    end

    // The first cycle with init_done allocates, and each port releases as
    // early as it can hold a cell
    if (manual.size() != 1) begin
      fail("no allocation in the first cycle with init_done");
    end
    next_alloc_ready = 1'b1;
    send(0, manual_release(manual[0], 1'b1));
    cycle();
    next_alloc_ready = 1'b1;
    send(1, manual_release(manual[1], 1'b0));
    cycle();
    fate_manual = 1'b0;
    send(2, manual_release(manual[2], 1'b1));
    cycle();
    if (early_seen != early_sent) begin
      fail($sformatf("%0d early releases, %0d counted", early_sent, early_seen));
    end
    check_quiet("first releases after init");
    manual.delete();
    $display("tb_cell_pool: init after %0d cycles, %0d early releases counted", since_reset,
             early_seen);
  endtask

  // Directed sends; an internal release waits until its port is free
  task automatic send_on(input int lane, input int port, input release_t entry);
    if (port == PORT_EGRESS) begin
      if (next_rel_valid[lane]) begin
        fail("testbench: two egress releases planned for one lane and cycle");
      end
      next_rel_valid[lane] = 1'b1;
      next_rel[lane] = entry;
    end else if (port == PORT_DROP) begin
      while (next_drop_valid[lane]) begin
        cycle();
        next_rel_valid = '0;
      end
      next_drop_valid[lane] = 1'b1;
      next_drop[lane] = entry;
    end else begin
      while (next_maint_valid[lane]) begin
        cycle();
        next_rel_valid = '0;
      end
      next_maint_valid[lane] = 1'b1;
      next_maint[lane] = entry;
    end
  endtask

  task automatic send(input int port, input release_t entry);
    send_on(0, port, entry);
  endtask

  // Streams that take in the next cycle, so that no more than the cells still
  // wanted are taken. One wanted cell comes from lane 1 only while lane 1 has
  // the only offer, since an offer stays on its stream until taken.
  function automatic logic [LANES-1:0] takers(input int wanted);
    logic [LANES-1:0] ready;
    ready = '0;
    if (wanted >= LANES) begin
      ready = '1;
    end else if (wanted == 1) begin
      ready[0] = 1'b1;
      if (LANES > 1 && alloc_valid[LANES-1] && !alloc_valid[0]) begin
        ready = '0;
        ready[LANES-1] = 1'b1;
      end
    end
    return ready;
  endfunction

  task automatic alloc_manual(input int count, input int releases, input tag_t tag);
    fate_manual = 1'b1;
    manual_releases = releases;
    manual_tag = tag;
    manual.delete();
    next_alloc_ready = takers(count);
    for (int waited = 0; manual.size() < count; waited++) begin
      if (waited > 2 * count + 64) begin
        fail($sformatf("only %0d of %0d cells allocated", manual.size(), count));
      end
      cycle();
      next_alloc_ready = takers(count - manual.size());
    end
    next_alloc_ready = 1'b0;
    fate_manual = 1'b0;
  endtask

  function automatic release_t manual_release(input cell_t ptr, input logic charged);
    return make_release(ptr, cell_tag[ptr], charged);
  endfunction

  // Hand every manual cell to the random sources
  function automatic void return_manual();
    foreach (manual[index]) begin
      repeat (releases_left[manual[index]]) begin
        egress_pending.push_back(manual_release(manual[index], 1'b1));
      end
    end
    manual.delete();
  endfunction

  task automatic release_everything();
    return_manual();
    set_traffic(0, 80, 80, 80);
    while (egress_pending.size() + drop_pending.size() + maint_pending.size() != 0) begin
      cycle();
    end
    check_quiet("all released");
    if (owned_count != 0) begin
      fail($sformatf("%0d cells still owned with nothing left to release", owned_count));
    end
    if (cfg.free_count != occ_t'(NUM_CELLS)) begin
      fail($sformatf("free_count %0d, all cells returned", cfg.free_count));
    end
  endtask

  // Every free cell once, then nothing
  task automatic allocate_everything();
    int idle;
    fate_manual = 1'b1;
    manual_releases = 1;
    manual_tag = random_tag(1'b0, 1);
    idle = 0;
    while (idle < 64) begin
      next_alloc_ready = '1;
      cycle();
      idle = (alloc_valid != '0) ? 0 : idle + 1;
    end
    next_alloc_ready = '0;
    fate_manual = 1'b0;
    settle();
    if (owned_count != NUM_CELLS) begin
      fail($sformatf("pool dry at %0d owned cells", owned_count));
    end
    if (!cfg.pool_empty || cfg.free_count != '0) begin
      fail("pool_empty or free_count wrong with every cell handed out");
    end
  endtask

  // Fill, then one allocation and two releases in every cycle
  task automatic test_sustained();
    int start_waits;
    int start_takes;
    int waits;
    int takes;
    set_fates(50, 50, 0, 0, 0, 0);
    set_traffic(100, 0, 0, 0);
    run(NUM_CELLS * 3 / 4);
    check_quiet("fill");

    set_traffic(100, 100, 100, 0);
    run(2);
    drop_waits = 0;
    run(NUM_CELLS / 4);
    if (drop_waits != 0) begin
      fail($sformatf("drops held %0d times with no maintenance traffic", drop_waits));
    end

    // Maintenance releases as well: drops held at most one cycle in eight
    set_fates(50, 50, 0, 0, 0, 0);
    for (int index = 0; index < NUM_CELLS / 8; index++) begin
      if (drop_pending.size() != 0) begin
        maint_pending.push_back(take(drop_pending));
      end
    end
    set_traffic(100, 100, 100, 100);
    run(8);
    start_waits = drop_waits;
    start_takes = maint_takes;
    run(SHARE_CYCLES);
    waits = drop_waits - start_waits;
    takes = maint_takes - start_takes;
    if (waits > LANES * (SHARE_CYCLES / 8 + 1) || takes < LANES * (SHARE_CYCLES / 8 - 1)) begin
      fail($sformatf("%0d drop waits, %0d maintenance releases", waits, takes));
    end
    check_quiet("sustained");
  endtask

  // A multicast cell is freed by its R-th release and not before
  task automatic test_mcast_exact();
    for (int replicas = 2; replicas <= MAX_REPLICAS; replicas++) begin
      alloc_manual(MCAST_CELLS, replicas, random_tag(1'b1, replicas));
      for (int round = 0; round < replicas - 1; round++) begin
        for (int index = 0; index < MCAST_CELLS; index++) begin
          send((round + index) % 2 == 0 ? 0 : 2, manual_release(manual[index], 1'b1));
          cycle();
        end
      end
      check_quiet($sformatf("R=%0d before last release", replicas));
      // Last replicas two at a time, one on each port
      for (int index = 0; index < MCAST_CELLS; index += 2) begin
        send(2, manual_release(manual[index], 1'b1));
        if (index + 1 < MCAST_CELLS) begin
          send(0, manual_release(manual[index+1], 1'b1));
        end
        cycle();
      end
      check_quiet($sformatf("R=%0d after last release", replicas));
    end
    manual.delete();
  endtask

  // Releases of one cell close together, on one port and on both
  task automatic test_back_to_back();
    tag_t tag;

    // Same cell on one port with 0 to 4 idle cycles between releases
    for (int gap = 0; gap <= 4; gap++) begin
      for (int port = 0; port <= 2; port += 2) begin
        alloc_manual(1, 3, random_tag(1'b1, 3));
        for (int replica = 0; replica < 3; replica++) begin
          send(port, manual_release(manual[0], 1'b1));
          cycle();
          run(gap);
        end
        check_quiet($sformatf("gap %0d on port %0d", gap, port));
      end
    end

    // Two cells interleaved every cycle
    for (int gap = 0; gap <= 2; gap++) begin
      alloc_manual(2, 4, random_tag(1'b1, 4));
      for (int replica = 0; replica < 8; replica++) begin
        send(0, manual_release(manual[replica%2], 1'b1));
        cycle();
        run(gap);
      end
      check_quiet($sformatf("interleaved, gap %0d", gap));
    end

    // Both ports on one cell in the same cycles, eight replicas
    tag = random_tag(1'b1, 8);
    alloc_manual(1, 8, tag);
    for (int replica = 0; replica < 4; replica++) begin
      send(0, manual_release(manual[0], 1'b1));
      send(2, manual_release(manual[0], 1'b1));
      cycle();
    end
    check_quiet("both ports, one cell");

    // Both ports, two cells, egress and maintenance crossing over
    alloc_manual(2, 6, random_tag(1'b1, 6));
    for (int replica = 0; replica < 6; replica++) begin
      send(0, manual_release(manual[replica%2], 1'b1));
      send(2, manual_release(manual[(replica+1)%2], 1'b1));
      cycle();
    end
    check_quiet("both ports, two cells");
    manual.delete();
  endtask

  // DR-2: a multicast cell completes while the egress port and a drop free
  // other cells in the cycles around it
  task automatic test_dr2();
    cell_t mcast_cells [$];
    cell_t egress_cells[$];
    cell_t drop_cells  [$];

    alloc_manual(2 * DR2_ROUNDS, 2, random_tag(1'b1, 2));
    mcast_cells = manual;
    alloc_manual(DR2_ROUNDS, 1, random_tag(1'b0, 1));
    egress_cells = manual;
    alloc_manual(2 * DR2_ROUNDS, 1, random_tag(1'b0, 1));
    drop_cells = manual;
    manual.delete();

    // First replica of every multicast cell
    foreach (mcast_cells[index]) begin
      send(index % 2 == 0 ? 0 : 2, manual_release(mcast_cells[index], 1'b1));
      cycle();
    end
    check_quiet("DR-2 first replicas");

    for (int round = 0; round < DR2_ROUNDS; round++) begin
      send(0, manual_release(mcast_cells[2*round], 1'b1));
      send(1, manual_release(drop_cells[2*round], 1'b0));
      cycle();
      send(0, manual_release(egress_cells[round], 1'b1));
      send(1, manual_release(drop_cells[2*round+1], 1'b0));
      send(2, manual_release(mcast_cells[2*round+1], 1'b1));
      cycle();
    end
    check_quiet("DR-2");
  endtask

  task automatic test_random(input int count, input int quiet_every);
    set_fates(30, 15, 5, 10, 5, 35);
    for (int done = 0; done < count; done += quiet_every) begin
      set_traffic($urandom_range(40, 100), $urandom_range(20, 100), $urandom_range(10, 100),
                  $urandom_range(10, 100));
      mcast_egress_pct = $urandom_range(20, 80);
      run(quiet_every);
      check_quiet("random traffic");
    end
  endtask

  // Pool dry, a few cells back, the spill buffer drained without a RAM word
  task automatic test_exhaustion();
    int start_manual;
    release_everything();
    allocate_everything();
    for (int index = 0; index < 18; index++) begin
      send(index % 3, manual_release(manual[index], index % 3 != 1));
      cycle();
    end
    for (int index = 0; index < 18; index++) begin
      void'(manual.pop_front());
    end
    check_quiet("refill while dry");
    if (cfg.free_count != 18 || cfg.pool_empty) begin
      fail("18 cells released into a dry pool");
    end
    start_manual = manual.size();
    fate_manual  = 1'b1;
    for (int index = 0; index < 40; index++) begin
      next_alloc_ready = '1;
      cycle();
    end
    fate_manual = 1'b0;
    settle();
    if (manual.size() - start_manual != 18 || !cfg.pool_empty) begin
      fail($sformatf("%0d of 18 released cells came back", manual.size() - start_manual));
    end
    release_everything();
  endtask

  // Two-lane cases

  // Cells of a dry pool that come back to it, so later allocations hand out
  // exactly these cells again
  task automatic dry_pool(input int count);
    release_everything();
    allocate_everything();
    for (int index = 0; index < count; index++) begin
      send_on(index % LANES, PORT_EGRESS, manual_release(manual[index], 1'b1));
      cycle();
    end
    for (int index = 0; index < count; index++) begin
      void'(manual.pop_front());
    end
    check_quiet("dry pool");
  endtask

  // Give the dry pool's cells back to the random sources
  task automatic refill_pool();
    manual.delete();
    for (int unsigned ptr = 0; ptr < NUM_CELLS; ptr++) begin
      repeat (releases_left[ptr]) begin
        egress_pending.push_back(manual_release(cell_t'(ptr), 1'b1));
      end
    end
    release_everything();
  endtask

  // Releases of one multicast cell on both egress lanes in one cycle, the last
  // pair included, for every R
  task automatic test_lane_pairs();
    for (int replicas = 2; replicas <= MAX_REPLICAS; replicas++) begin
      alloc_manual(MCAST_CELLS, replicas, random_tag(1'b1, replicas));
      for (int index = 0; index < MCAST_CELLS; index++) begin
        for (int left = replicas; left > 0; left -= 2) begin
          if (left >= 2) begin
            send_on(0, PORT_EGRESS, manual_release(manual[index], 1'b1));
            send_on(1, PORT_EGRESS, manual_release(manual[index], 1'b1));
          end else begin
            send_on(index % 2, PORT_EGRESS, manual_release(manual[index], 1'b1));
          end
          cycle();
        end
      end
      check_quiet($sformatf("lane pairs, R=%0d", replicas));
    end
    manual.delete();
  endtask

  // The cases of the ownership model, each with gaps of 0 to 3 cycles where it
  // has two steps. Walker 0 counts on count lane 0 behind egress lane 0.
  task automatic test_model_cases();
    tag_t tag;
    tag = random_tag(1'b1, 2);

    // Walker 0 and egress lane 1 on one cell in one cycle
    alloc_manual(1, 2, tag);
    send_on(0, PORT_MAINT, manual_release(manual[0], 1'b1));
    send_on(1, PORT_EGRESS, manual_release(manual[0], 1'b1));
    cycle();
    check_quiet("walker 0 beside egress lane 1");

    // Egress lane 0, then walker 0 on the same count lane after a gap
    for (int gap = 0; gap <= 3; gap++) begin
      alloc_manual(1, 2, tag);
      send_on(0, PORT_EGRESS, manual_release(manual[0], 1'b1));
      if (gap == 0) begin
        send_on(0, PORT_MAINT, manual_release(manual[0], 1'b1));
        cycle();
      end else begin
        cycle();
        run(gap - 1);
        send_on(0, PORT_MAINT, manual_release(manual[0], 1'b1));
        cycle();
      end
      check_quiet($sformatf("egress lane 0 then walker 0, gap %0d", gap));
    end

    // The cell completed by egress lane 1 beside walker 0 is used again, and
    // must be freed at exactly its second release
    dry_pool(1);
    for (int round = 0; round < 4; round++) begin
      alloc_manual(1, 2, tag);
      send_on(0, PORT_MAINT, manual_release(manual[0], 1'b1));
      send_on(1, PORT_EGRESS, manual_release(manual[0], 1'b1));
      cycle();
      check_quiet("completed in one cycle");
      alloc_manual(1, 2, tag);
      send_on(round % 2, PORT_EGRESS, manual_release(manual[0], 1'b1));
      cycle();
      check_quiet("reused cell after one release");
      if (cfg.free_count != '0) begin
        fail("reused cell freed by its first release");
      end
      send_on(0, PORT_EGRESS, manual_release(manual[0], 1'b1));
      cycle();
      check_quiet("reused cell after its last release");
    end
    manual.delete();
    refill_pool();
  endtask

  // R = 8 on a few cells used over and over, releases spread over every port
  // of both lanes with collisions, so the partial counts wrap
  task automatic test_wrap();
    cell_t planned[$];
    dry_pool(4);
    for (int round = 0; round < 24; round++) begin
      int replicas;
      replicas = (round % 3 == 0) ? $urandom_range(2, MAX_REPLICAS) : MAX_REPLICAS;
      alloc_manual(4, replicas, random_tag(1'b1, replicas));
      planned.delete();
      foreach (manual[index]) begin
        repeat (replicas) planned.push_back(manual[index]);
      end
      planned.shuffle();
      while (planned.size() != 0) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (planned.size() != 0 && $urandom_range(0, 2) != 0) begin
            send_on(lane, PORT_EGRESS, manual_release(planned.pop_front(), 1'b1));
          end
          if (planned.size() != 0 && !next_maint_valid[lane] && $urandom_range(0, 2) != 0) begin
            send_on(lane, PORT_MAINT, manual_release(planned.pop_front(), 1'b1));
          end
        end
        cycle();
      end
      check_quiet($sformatf("wrap round %0d", round));
      if (cfg.free_count != occ_t'(4)) begin
        fail("wrap round left cells owned");
      end
    end
    manual.delete();
    refill_pool();
  endtask

  // One cell released on alternating lanes every cycle and after short gaps
  task automatic test_forwarding();
    for (int gap = 0; gap <= 3; gap++) begin
      alloc_manual(1, MAX_REPLICAS, random_tag(1'b1, MAX_REPLICAS));
      for (int replica = 0; replica < MAX_REPLICAS; replica++) begin
        send_on(replica % 2, (replica % 3 == 2) ? PORT_MAINT : PORT_EGRESS, manual_release(
                manual[0], 1'b1));
        cycle();
        run(gap);
      end
      check_quiet($sformatf("alternating lanes, gap %0d", gap));
    end
    manual.delete();
  endtask

  // With one cell left and both streams asking, lane 0 gets it
  task automatic test_last_cell();
    int start_count[LANES];
    dry_pool(0);
    for (int round = 0; round < 8; round++) begin
      start_count = lane_allocations;
      send_on(round % 2, round % 3 == 0 ? PORT_DROP : PORT_EGRESS, manual_release(
              manual[0], round % 3 != 0));
      void'(manual.pop_front());
      fate_manual = 1'b1;
      manual_releases = 1;
      manual_tag = random_tag(1'b0, 1);
      for (int index = 0; index < SETTLE; index++) begin
        next_alloc_ready = '1;
        cycle();
      end
      next_alloc_ready = '0;
      fate_manual = 1'b0;
      settle();
      if (lane_allocations[0] != start_count[0] + 1 || lane_allocations[LANES-1] != start_count[LANES-1]) begin
        fail($sformatf(
             "last cell went to lane 0 %0d times, lane 1 %0d times",
             lane_allocations[0] - start_count[0],
             lane_allocations[LANES-1] - start_count[LANES-1]
             ));
      end
    end
    refill_pool();
  endtask

  // Walker 1's counted release loses count lane 1 to egress lane 1 every cycle,
  // so multicast emission is held in both halves until egress stops
  task automatic test_hold_both();
    int held_after;
    alloc_manual(64, MAX_REPLICAS, random_tag(1'b1, MAX_REPLICAS));
    send_on(LANES - 1, PORT_EGRESS, manual_release(manual[0], 1'b1));
    send_on(LANES - 1, PORT_MAINT, manual_release(manual[1], 1'b1));
    cycle();
    held_after = -1;
    for (int index = 0; index < 40; index++) begin
      send_on(LANES - 1, PORT_EGRESS, manual_release(manual[2+index%60], 1'b1));
      cycle();
      if (maint_hold != '0 && held_after < 0) begin
        held_after = index;
      end
    end
    if (held_after < 0) begin
      fail("no multicast hold while walker 1 waits");
    end
    if (!maint_taken[LANES-1] && !next_maint_valid[LANES-1]) begin
      run(4);
    end
    check_quiet("hold with walker 1");
    if (maint_hold != '0) begin
      fail("multicast hold stays after the walker's release was taken");
    end
    return_manual();
    release_everything();
  endtask

  // Overload in which every arriving cell is dropped: both streams allocate and
  // both internal ports free a dropped cell in every cycle
  task automatic test_overload();
    int start_allocations;
    int start_drops;
    int start_waits;
    set_fates(0, 100, 0, 0, 0, 0);
    set_traffic(100, 0, 100, 0);
    run(64);
    start_allocations = allocations;
    start_drops = releases_sent[1];
    start_waits = drop_waits;
    run(2000);
    if (allocations - start_allocations != LANES * 2000) begin
      fail($sformatf("%0d allocations in 2000 cycles of overload", allocations - start_allocations
           ));
    end
    if (releases_sent[1] - start_drops < LANES * 2000 - LANES || drop_waits != start_waits) begin
      fail($sformatf(
           "%0d drops taken, %0d waits in 2000 cycles of overload",
           releases_sent[1] - start_drops,
           drop_waits - start_waits
           ));
    end
    check_quiet("overload");
  endtask

  // DR-8: reset in the middle of traffic
  task automatic test_reset_in_traffic();
    set_fates(30, 15, 5, 10, 5, 35);
    set_traffic(80, 60, 60, 60);
    run(3000);
    reset_pool(3);
    test_random(9000, 3000);
  endtask

  initial begin
    rst_n = 1'b0;
    alloc_ready = '0;
    rel_valid = '0;
    drop_valid = '0;
    maint_valid = '0;
    drop_entry = '0;
    maint_entry = '0;
    next_rel = '0;
    next_drop = '0;
    next_maint = '0;
    cur_drop_valid = '0;
    cur_maint_valid = '0;
    drop_taken = '0;
    maint_taken = '0;
    next_drop_valid = '0;
    next_maint_valid = '0;
    lane_allocations = '{default: 0};
    check_rate = 1'b0;
    init_before = 1'b0;
    fate_manual = 1'b0;
    mcast_egress_pct = 50;
    cycles = 0;
    allocations = 0;
    frees = 0;
    mcast_frees = 0;
    drop_waits = 0;
    maint_takes = 0;
    releases_sent = '{default: 0};
    set_fates(30, 15, 5, 10, 5, 35);
    set_traffic(0, 0, 0, 0);
    for (int unsigned ptr = 0; ptr < NUM_CELLS; ptr++) begin
      releases_left[ptr] = 0;
    end
    void_model();

    reset_pool(4);
    check_rate = 1'b1;
    test_sustained();
    test_mcast_exact();
    test_back_to_back();
    test_dr2();
    test_random(24000, 4000);
    test_exhaustion();
    test_reset_in_traffic();
    if (LANES > 1) begin
      check_rate = 1'b0;
      release_everything();
      test_overload();
      test_lane_pairs();
      test_model_cases();
      test_forwarding();
      test_hold_both();
      test_wrap();
      test_last_cell();
      check_rate = 1'b1;
      test_random(8000, 4000);
    end
    release_everything();
    allocate_everything();

    $display("tb_cell_pool: %0d cycles, %0d allocations, %0d frees, %0d multicast discharges",
             cycles, allocations, frees, mcast_frees);
    $display("tb_cell_pool: releases egress %0d, drop %0d, maintenance %0d", releases_sent[0],
             releases_sent[1], releases_sent[2]);
    $display("PASS tb_cell_pool");
    $finish;
  end

endmodule
