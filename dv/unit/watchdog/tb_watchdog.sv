// Pause-storm watchdog against the testbench's own model of the storm rule
module tb_watchdog;
  import ltm_pkg::*;

  logic                             clk = 1'b0;
  logic                             rst_n = 1'b0;
  logic [NUM_PORTS*NUM_CLASSES-1:0] rx_pause;

  always #1 clk = ~clk;

  ltm_queue_if queue[HALVES] ();
  ltm_thresh_if thresh ();
  ltm_wd_if wd ();

  ltm_watchdog u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .rx_pause(rx_pause),
      .queue   (queue),
      .thresh  (thresh.wd),
      .wd      (wd.wd)
  );

  int unsigned cycle;
  int unsigned entries;
  int unsigned commits;
  int unsigned double_pops;

  // The dequeue halves, reached by index. A queue is popped and reported empty by its own
  // half, and the other half shows it empty.
  virtual ltm_queue_if half_if[HALVES];

  function automatic int unsigned half_of(input int unsigned q);
    return int'(half_of_queue(queue_t'(q)));
  endfunction

  function automatic bit queue_empty(input int unsigned q);
    return half_if[half_of(q)].empty[q];
  endfunction

  function automatic bit queue_popped(input int unsigned q);
    for (int unsigned h = 0; h < HALVES; h++) begin
      if (half_if[h].pop_valid && half_if[h].pop_queue == queue_t'(q)) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic set_empty(input int unsigned q, input bit value);
    half_if[half_of(q)].empty[q] = value;
  endtask

  task automatic pop(input int unsigned q);
    half_if[half_of(q)].pop_valid = 1'b1;
    half_if[half_of(q)].pop_queue = queue_t'(q);
  endtask

  task automatic no_pops();
    for (int unsigned h = 0; h < HALVES; h++) half_if[h].pop_valid = 1'b0;
  endtask

  task automatic fail(input string text);
    $fatal(1, "FAIL cycle %0d: %s", cycle, text);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  function automatic bit lossless_of(input int unsigned q);
    return thresh.lossless[q/NUM_CLASSES][q%NUM_CLASSES];
  endfunction

  // Model. Pause is taken through a register, new settings count from the cycle after the
  // commit pulse, a storm starts after WD_TIMEOUT held cycles in a row and ends after
  // WD_RESTORE cycles in a row without pause, one at least.
  bit          m_enabled;
  int unsigned m_timeout;
  int unsigned m_restore;
  bit          m_pause   [NUM_QUEUES];
  bit          m_storm   [NUM_QUEUES];
  int unsigned m_run     [NUM_QUEUES];
  bit          m_event;

  always @(posedge clk) begin
    bit entered;
    if (!rst_n) begin
      m_enabled = 1'b0;
      m_timeout = 0;
      m_restore = 0;
      m_event   = 1'b0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        m_pause[q] = 1'b0;
        m_storm[q] = 1'b0;
        m_run[q]   = 0;
      end
    end else begin
      entered = 1'b0;
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        bit held;
        held = m_pause[q] && !queue_empty(q) && !queue_popped(q);
        if (!m_enabled || !lossless_of(q)) begin
          m_storm[q] = 1'b0;
          m_run[q]   = 0;
        end else if (!m_storm[q]) begin
          m_run[q] = held ? m_run[q] + 1 : 0;
          if (m_run[q] >= m_timeout) begin
            m_storm[q] = 1'b1;
            m_run[q]   = 0;
            entered    = 1'b1;
          end
        end else begin
          m_run[q] = m_pause[q] ? 0 : m_run[q] + 1;
          if (m_run[q] >= m_restore && m_run[q] >= 1) begin
            m_storm[q] = 1'b0;
            m_run[q]   = 0;
          end
        end
        m_pause[q] = rx_pause[q];
      end
      m_event = entered;
      if (wd.commit) begin
        m_enabled = wd.timeout != 0;
        m_timeout = wd.timeout;
        m_restore = wd.restore;
      end
    end
  end

  // Compared on every falling edge, the storm output already masked by the live lossless set
  always @(negedge clk) begin
    if (rst_n) begin
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        if (wd.storm[q] !== (m_storm[q] && lossless_of(q))) begin
          fail($sformatf("queue %0d storm %b, model %b", q, wd.storm[q], m_storm[q]));
        end
      end
      if (wd.storm_event !== m_event) begin
        fail($sformatf("storm_event %b, model %b", wd.storm_event, m_event));
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) entries += wd.storm_event;
  end

  // Stimulus, changed on the falling edge
  task automatic quiet();
    rx_pause = '0;
    for (int unsigned h = 0; h < HALVES; h++) begin
      half_if[h].pop_valid = 1'b0;
      half_if[h].pop_queue = '0;
      half_if[h].pop_tier = TIER_DWRR;
      half_if[h].done_valid = 1'b0;
      half_if[h].done_queue = '0;
      half_if[h].done_desc = '0;
      half_if[h].done_tier = TIER_DWRR;
      half_if[h].empty = '1;
    end
    for (int p = 0; p < NUM_PORTS; p++) thresh.lossless[p] = '0;
    wd.timeout = '0;
    wd.restore = '0;
    wd.commit  = 1'b0;
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // New live values and their commit pulse, as the register block gives them
  task automatic settings(input int unsigned timeout, input int unsigned restore);
    wd.timeout = WD_TIME_W'(timeout);
    wd.restore = WD_TIME_W'(restore);
    wd.commit  = 1'b1;
    commits++;
    @(negedge clk);
    wd.commit = 1'b0;
    @(negedge clk);
  endtask

  function automatic int unsigned queue_of(input int unsigned port, input int unsigned class_of);
    return port * NUM_CLASSES + class_of;
  endfunction

  // Cycles from the first falling edge with pause driven to the first with storm seen
  task automatic run_until_storm(input int unsigned q, input int unsigned limit,
                                 output int unsigned cycles);
    cycles = 0;
    while (!wd.storm[q]) begin
      @(negedge clk);
      cycles++;
      if (cycles > limit) fail($sformatf("queue %0d never entered storm", q));
    end
  endtask

  // Storm exactly at the timeout, entry pulse, restore after the pause clears
  task automatic test_exact();
    int unsigned q;
    int unsigned cycles;
    int unsigned timeouts[$];
    timeouts = {1, 2, 3, 10, 100};
    q = queue_of(2, 3);
    thresh.lossless[2] = 8'h08;
    foreach (timeouts[i]) begin
      settings(timeouts[i], 0);
      set_empty(q, 1'b0);
      rx_pause[q] = 1'b1;
      run_until_storm(q, 1000, cycles);
      // One edge into the pause register, then the timeout in held cycles
      if (cycles != timeouts[i] + 1) begin
        fail($sformatf("timeout %0d: storm after %0d cycles", timeouts[i], cycles));
      end
      if (!wd.storm_event) fail("no storm_event with the storm");
      @(negedge clk);
      if (wd.storm_event) fail("storm_event longer than one cycle");
      // Still in storm with the queue empty while the pause holds
      set_empty(q, 1'b1);
      idle(20);
      if (!wd.storm[q]) fail("storm ended while paused");
      rx_pause[q] = 1'b0;
      idle(3);
      if (wd.storm[q]) fail("restore 0 did not end the storm at once");
    end
  endtask

  // A pop or an empty queue restarts the timer
  task automatic test_restart();
    int unsigned q;
    int unsigned cycles;
    q = queue_of(5, 6);
    thresh.lossless[5] = 8'h40;
    settings(20, 0);
    set_empty(q, 1'b0);
    rx_pause[q] = 1'b1;
    idle(15);
    pop(q);
    @(negedge clk);
    no_pops();
    run_until_storm(q, 100, cycles);
    if (cycles != 20) fail($sformatf("storm %0d cycles after a pop, expected 20", cycles));
    rx_pause[q] = 1'b0;
    idle(3);
    // A pop of another queue does not restart it
    rx_pause[q] = 1'b1;
    idle(10);
    pop(q + 1);
    @(negedge clk);
    no_pops();
    set_empty(q, 1'b1);
    idle(2);
    set_empty(q, 1'b0);
    run_until_storm(q, 100, cycles);
    if (cycles != 20) fail($sformatf("storm %0d cycles after an empty queue, expected 20", cycles));
    rx_pause[q] = 1'b0;
    set_empty(q, 1'b1);
    idle(3);
  endtask

  // WD_RESTORE counts cycles in a row without pause
  task automatic test_restore();
    int unsigned q;
    int unsigned cycles;
    q = queue_of(0, 0);
    thresh.lossless[0] = 8'h01;
    settings(4, 30);
    set_empty(q, 1'b0);
    rx_pause[q] = 1'b1;
    run_until_storm(q, 100, cycles);
    rx_pause[q] = 1'b0;
    idle(20);
    rx_pause[q] = 1'b1;
    idle(1);
    rx_pause[q] = 1'b0;
    cycles = 0;
    while (wd.storm[q]) begin
      @(negedge clk);
      cycles++;
      if (cycles > 100) fail("storm never ended");
    end
    // One edge into the pause register, then 30 clear cycles
    if (cycles != 31)
      fail($sformatf("storm ended %0d cycles after the pause, expected 31", cycles));
    set_empty(q, 1'b1);
    settings(4, 0);
  endtask

  // Only lossless classes storm, and a class made lossy leaves storm at once
  task automatic test_lossless();
    int unsigned q;
    int unsigned cycles;
    q = queue_of(7, 1);
    thresh.lossless[7] = 8'h00;
    settings(5, 0);
    set_empty(q, 1'b0);
    rx_pause[q] = 1'b1;
    idle(50);
    if (wd.storm != '0) fail("storm on a lossy class");
    thresh.lossless[7] = 8'h02;
    run_until_storm(q, 100, cycles);
    if (cycles != 5) fail($sformatf("storm %0d cycles after the class became lossless", cycles));
    thresh.lossless[7] = 8'h00;
    idle(1);
    if (wd.storm[q]) fail("storm held on a lossy class");
    idle(2);
    thresh.lossless[7] = 8'h02;
    idle(1);
    if (wd.storm[q]) fail("storm came back with the lossless bit");
    run_until_storm(q, 100, cycles);
    rx_pause[q] = 1'b0;
    set_empty(q, 1'b1);
    idle(3);
  endtask

  // Timeout 0 turns the watchdog off and ends every storm, a lower timeout fires at once
  task automatic test_off();
    int unsigned q;
    int unsigned cycles;
    q = queue_of(3, 4);
    thresh.lossless[3] = 8'h10;
    settings(1000, 0);
    set_empty(q, 1'b0);
    rx_pause[q] = 1'b1;
    idle(200);
    if (wd.storm[q]) fail("storm before the timeout");
    settings(50, 0);
    if (!wd.storm[q]) fail("a timeout lowered below the timer did not fire");
    settings(0, 0);
    if (wd.storm != '0) fail("storm with the watchdog off");
    idle(3000);
    if (wd.storm != '0) fail("storm with the watchdog off");
    settings(7, 0);
    run_until_storm(q, 100, cycles);
    rx_pause[q] = 1'b0;
    set_empty(q, 1'b1);
    idle(3);
  endtask

  // Every queue at once against the model
  task automatic test_random(input int unsigned cycles, input int unsigned pause_odds);
    for (int p = 0; p < NUM_PORTS; p++) thresh.lossless[p] = 8'($urandom);
    settings($urandom_range(40, 1), $urandom_range(20));
    for (int unsigned n = 0; n < cycles; n++) begin
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        if ($urandom_range(pause_odds) == 0) rx_pause[q] = !rx_pause[q];
        if ($urandom_range(50) == 0) set_empty(q, !queue_empty(q));
      end
      // One pop a half, each of its own queues
      for (int unsigned h = 0; h < HALVES; h++) begin
        queue_t popped;
        half_if[h].pop_valid = $urandom_range(7) == 0;
        popped = queue_t'($urandom);
        if (HALVES > 1) popped[CLASS_W] = h[0];
        half_if[h].pop_queue = popped;
      end
      if (HALVES > 1 && half_if[0].pop_valid && half_if[HALVES-1].pop_valid) double_pops++;
      wd.commit = 1'b0;
      if ($urandom_range(999) == 0) begin
        wd.timeout = ($urandom_range(9) == 0) ? '0 : WD_TIME_W'($urandom_range(60, 1));
        wd.restore = WD_TIME_W'($urandom_range(30));
        wd.commit  = 1'b1;
        commits++;
      end
      if ($urandom_range(499) == 0) thresh.lossless[$urandom_range(NUM_PORTS-1)] = 8'($urandom);
      @(negedge clk);
    end
    quiet();
    settings(0, 0);
  endtask

  // Two-lane build: both halves pop in one cycle, and a half's pops leave the other half's
  // queues alone
  task automatic test_halves();
    int unsigned even_queue;
    int unsigned odd_queue;
    int unsigned cycles;
    even_queue = queue_of(2, 5);
    odd_queue = queue_of(3, 5);
    thresh.lossless[2] = 8'h20;
    thresh.lossless[3] = 8'h20;
    settings(30, 0);
    set_empty(even_queue, 1'b0);
    set_empty(odd_queue, 1'b0);
    rx_pause[even_queue] = 1'b1;
    rx_pause[odd_queue]  = 1'b1;
    idle(10);

    // Pops of other queues in both halves every cycle restart neither timer
    for (int unsigned n = 0; n < 20; n++) begin
      pop(even_queue + NUM_CLASSES * 2);
      pop(odd_queue + NUM_CLASSES * 2);
      @(negedge clk);
    end
    no_pops();
    run_until_storm(odd_queue, 100, cycles);
    if (!wd.storm[even_queue]) fail("storms of the two halves apart");
    rx_pause[even_queue] = 1'b0;
    rx_pause[odd_queue]  = 1'b0;
    idle(3);

    // Both queues popped together restart both, one popped restarts only its own
    rx_pause[even_queue] = 1'b1;
    rx_pause[odd_queue]  = 1'b1;
    idle(20);
    pop(even_queue);
    pop(odd_queue);
    @(negedge clk);
    no_pops();
    idle(20);
    pop(odd_queue);
    @(negedge clk);
    no_pops();
    run_until_storm(even_queue, 100, cycles);
    if (cycles != 9) fail($sformatf("even queue storm %0d cycles after the pops", cycles));
    if (wd.storm[odd_queue]) fail("odd queue storm despite its own pop");
    run_until_storm(odd_queue, 100, cycles);
    if (cycles != 21) fail($sformatf("odd queue storm %0d cycles after the even one", cycles));
    rx_pause[even_queue] = 1'b0;
    rx_pause[odd_queue]  = 1'b0;
    set_empty(even_queue, 1'b1);
    set_empty(odd_queue, 1'b1);
    idle(3);
    $display("halves: ok");
  endtask

  initial begin
    half_if[0] = queue[0];
    half_if[HALVES-1] = queue[HALVES-1];
    cycle = 0;
    entries = 0;
    commits = 0;
    double_pops = 0;
    quiet();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    test_exact();
    test_restart();
    test_restore();
    test_lossless();
    test_off();
    if (HALVES > 1) test_halves();
    test_random(20000, 8);
    test_random(20000, 100);
    test_random(20000, 1000);

    // Reset ends every storm
    thresh.lossless[1] = 8'h01;
    settings(3, 100);
    set_empty(8, 1'b0);
    rx_pause[8] = 1'b1;
    idle(10);
    if (!wd.storm[8]) fail("no storm before the reset");
    rst_n = 1'b0;
    idle(2);
    if (wd.storm != '0) fail("storm through reset");
    rst_n = 1'b1;
    idle(20);
    if (wd.storm != '0) fail("storm after reset with the watchdog off");

    $display("%0d storm entries, %0d commits, %0d cycles with two pops", entries, commits,
             double_pops);
    if (entries < 100) fail("random traffic made too few storms");
    if (HALVES > 1 && double_pops < 500) fail("random traffic made too few double pops");
    $display("PASS");
    $finish;
  end

endmodule
