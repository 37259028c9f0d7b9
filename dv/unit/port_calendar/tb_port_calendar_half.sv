// One half's port calendar against the testbench's own slot, credit and drained models
module tb_port_calendar_half
  import ltm_pkg::*;
#(
    parameter int unsigned HALF = 0
) (
    output logic done
);

  // Modes with two and four ports in the sequence, and the busy port of the drained test
  localparam breakout_e TWO_PORTS = LANES > 1 ? MODE_4X100G : MODE_2X100G;
  localparam breakout_e FOUR_PORTS = LANES > 1 ? MODE_8X50G : MODE_4X50G;
  localparam breakout_e MOST_PORTS = LANES > 1 ? MODE_8X50G : MODE_8X25G;
  localparam int unsigned BUSY_PORT = LANES > 1 ? 3 : 5;

  logic                 clk = 1'b0;
  logic                 rst_n = 1'b0;
  logic [NUM_PORTS-1:0] egr_credit;

  always #1 clk = ~clk;

  ltm_slot_if slot ();
  ltm_port_if port ();
  ltm_cfg_if cfg ();

  ltm_port_calendar #(
      .HALF(HALF)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .egr_credit(egr_credit),
      .slot      (slot.cal),
      .port      (port.cal),
      .cfg       (cfg.cal)
  );

  // Test settings, changed on the falling edge only
  int unsigned                 emit_percent;
  int unsigned                 return_percent;
  int unsigned                 extra_percent;
  int unsigned                 idle_percent;
  logic                        idle_hold;
  logic                        reset_pulse;

  // Model
  int unsigned                 cycle;
  breakout_e                   model_mode;
  logic                        model_valid;
  port_t                       model_port;
  int unsigned                 held              [NUM_PORTS];
  logic        [NUM_PORTS-1:0] idle_last;
  logic        [NUM_PORTS-1:0] expect_up;
  logic        [NUM_PORTS-1:0] expect_ok;
  logic        [NUM_PORTS-1:0] expect_over;
  logic        [NUM_PORTS-1:0] expect_early;
  logic        [NUM_PORTS-1:0] expect_drained;

  // Statistics
  int unsigned                 emitted           [NUM_PORTS];
  int unsigned                 over_count        [NUM_PORTS];
  int unsigned                 early_count       [NUM_PORTS];
  int unsigned                 drained_cycles    [NUM_PORTS];
  int unsigned                 slots             [NUM_PORTS];
  int unsigned                 mode_switches;

  // Values driven in the next cycle
  logic                        next_emit_valid;
  port_t                       next_emit_port;
  logic        [NUM_PORTS-1:0] next_credit;
  logic        [NUM_PORTS-1:0] next_adm_idle;
  logic        [NUM_PORTS-1:0] next_queues_empty;
  logic        [NUM_PORTS-1:0] next_sched_idle;
  logic        [NUM_PORTS-1:0] next_deq_idle;
  logic        [NUM_PORTS-1:0] next_repl_idle;

  // Ports in the half's sequence. Half h has ports h, h + 2, h + 4 and h + 6 when there
  // are two halves.
  function automatic int unsigned ports_in_mode(input breakout_e m);
    if (LANES > 1) return m == MODE_4X100G ? 2 : 4;
    case (m)
      MODE_2X100G: return 2;
      MODE_4X50G:  return 4;
      MODE_8X25G:  return 8;
      default:     return 8;
    endcase
  endfunction

  function automatic port_t port_of(input int unsigned index);
    return port_t'(index * HALVES + HALF);
  endfunction

  function automatic logic own(input int unsigned p);
    return p % HALVES == HALF;
  endfunction

  function automatic logic [NUM_PORTS-1:0] mode_mask(input breakout_e m);
    logic [NUM_PORTS-1:0] mask;
    mask = '0;
    for (int unsigned i = 0; i < ports_in_mode(m); i++) begin
      mask[port_of(i)] = 1'b1;
    end
    return mask;
  endfunction

  // Mode code of a random pick, among the codes the build accepts
  function automatic breakout_e random_mode();
    if (LANES > 1) return $urandom_range(1) ? MODE_8X50G : MODE_4X100G;
    return breakout_e'($urandom_range(2));
  endfunction

  task automatic fail(input string text);
    $fatal(1, "FAIL cycle %0d: %s", cycle, text);
  endtask

  task automatic clear_stats();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      emitted[p] = 0;
      over_count[p] = 0;
      early_count[p] = 0;
      drained_cycles[p] = 0;
      slots[p] = 0;
    end
    mode_switches = 0;
  endtask

  task automatic model_clear();
    cycle = 0;
    model_mode = RESET_MODE;
    model_valid = 1'b0;
    model_port = port_of(0);
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      held[p] = 0;
    end
    idle_last = '0;
    expect_up = '0;
    expect_ok = '0;
    expect_over = '0;
    expect_early = '0;
    expect_drained = '0;
    next_emit_valid = 1'b0;
    next_emit_port = '0;
    next_credit = '0;
  endtask

  // Outputs of this cycle against the values the model expected for it
  task automatic compare();
    if (slot.slot_valid !== model_valid) begin
      fail($sformatf("slot_valid %b, expected %b", slot.slot_valid, model_valid));
    end
    if (model_valid && slot.slot_port !== model_port) begin
      fail($sformatf("slot_port %0d, expected %0d", slot.slot_port, model_port));
    end
    if (port.up !== expect_up) begin
      fail($sformatf("up %b, expected %b", port.up, expect_up));
    end
    if (slot.credit_ok !== expect_ok) begin
      fail($sformatf("credit_ok %b, expected %b", slot.credit_ok, expect_ok));
    end
    if (cfg.credit_over !== expect_over) begin
      fail($sformatf("credit_over %b, expected %b", cfg.credit_over, expect_over));
    end
    if (cfg.credit_early !== expect_early) begin
      fail($sformatf("credit_early %b, expected %b", cfg.credit_early, expect_early));
    end
    if (cfg.drained !== expect_drained) begin
      fail($sformatf("drained %b, expected %b", cfg.drained, expect_drained));
    end
  endtask

  // Expected outputs of the next cycle from this cycle's inputs
  task automatic predict();
    logic [NUM_PORTS-1:0] idle_now;
    int unsigned last;

    // Port state and drained status from this cycle's mode and counts
    expect_up = cfg.port_enable & mode_mask(model_mode);
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      idle_now[p] = own(p) && port.adm_idle[p] && port.queues_empty[p] && port.sched_idle[p] &&
          port.deq_idle[p] && port.repl_idle[p] && held[p] == 0;
    end
    expect_drained = idle_now & idle_last;
    idle_last = idle_now;

    // Credits: the egress side holds one entry per emitted cell until its pulse
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      logic emit;
      emit = slot.emit_valid && slot.emit_port == port_t'(p);
      expect_over[p] = 1'b0;
      expect_early[p] = 1'b0;
      if (!own(p)) begin
        expect_ok[p] = 1'b0;
        continue;
      end
      if (emit) begin
        emitted[p]++;
      end
      if (egr_credit[p] && !cfg.init_done) begin
        expect_early[p] = 1'b1;
        early_count[p]++;
      end else if (egr_credit[p] && held[p] == 0 && !emit) begin
        expect_over[p] = 1'b1;
        over_count[p]++;
      end else if (egr_credit[p]) begin
        held[p] = held[p] + 32'(emit) - 1;
        emit = 1'b0;
      end
      if (emit) begin
        held[p] = held[p] + 1;
      end
      expect_ok[p] = held[p] < int'(cfg.credit_depth[p]);
    end

    // Slot sequence, a new mode from the first slot of a sequence on
    if (model_valid) begin
      slots[model_port]++;
    end
    if (!cfg.init_done) begin
      model_valid = 1'b0;
      model_port  = port_of(0);
      model_mode  = cfg.mode;
    end else begin
      last = port_of(ports_in_mode(model_mode) - 1);
      if (!model_valid || int'(model_port) == last) begin
        if (model_valid && model_mode != cfg.mode) begin
          mode_switches++;
        end
        model_mode = cfg.mode;
        model_port = port_of(0);
      end else begin
        model_port = model_port + port_t'(HALVES);
      end
      model_valid = 1'b1;
    end
  endtask

  // Emissions in own slots with credit, credit pulses for held entries and some extra ones
  task automatic stimulate();
    next_emit_valid = 1'b0;
    next_emit_port  = model_port;
    if (model_valid && expect_ok[model_port] && $urandom_range(99) < emit_percent) begin
      next_emit_valid = 1'b1;
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      next_credit[p] = 1'b0;
      if (held[p] != 0 && $urandom_range(99) < return_percent) begin
        next_credit[p] = 1'b1;
      end
      if ($urandom_range(999) < extra_percent) begin
        next_credit[p] = 1'b1;
      end
    end
    if (!idle_hold) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        next_adm_idle[p] = $urandom_range(99) < idle_percent;
        next_queues_empty[p] = $urandom_range(99) < idle_percent;
        next_sched_idle[p] = $urandom_range(99) < idle_percent;
        next_deq_idle[p] = $urandom_range(99) < idle_percent;
        next_repl_idle[p] = $urandom_range(99) < idle_percent;
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      model_clear();
      next_credit = {NUM_PORTS{reset_pulse}};
    end else begin
      compare();
      predict();
      stimulate();
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (cfg.drained[p]) drained_cycles[p]++;
      end
      cycle++;
    end
    slot.emit_valid <= next_emit_valid;
    slot.emit_port <= next_emit_port;
    egr_credit <= next_credit;
    port.adm_idle <= next_adm_idle;
    port.queues_empty <= next_queues_empty;
    port.sched_idle <= next_sched_idle;
    port.deq_idle <= next_deq_idle;
    port.repl_idle <= next_repl_idle;
  end

  // Test steps
  task automatic start(input breakout_e m, input logic init);
    @(negedge clk);
    rst_n = 1'b0;
    cfg.mode = m;
    cfg.init_done = init;
    cfg.port_enable = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      cfg.credit_depth[p] = CREDIT_W'(16);
    end
    emit_percent = 0;
    return_percent = 0;
    extra_percent = 0;
    idle_percent = 0;
    idle_hold = 1'b1;
    reset_pulse = 1'b0;
    next_adm_idle = '0;
    next_queues_empty = '0;
    next_sched_idle = '0;
    next_deq_idle = '0;
    next_repl_idle = '0;
    clear_stats();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic run(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic expect_count(input string what, input int unsigned got, input int unsigned want);
    if (got != want) begin
      fail($sformatf("%s: %0d, expected %0d", what, got, want));
    end
  endtask

  // Slot sequence of each mode, and mode changes at the end of a sequence
  task automatic test_sequences();
    start(TWO_PORTS, 1'b1);
    cfg.port_enable = 8'hf5;
    run(40);
    expect_count("first port's slots in the two-port sequence", slots[port_of(0)], 20);
    expect_count("third port's slots in the two-port sequence", slots[port_of(2)], 0);
    if (LANES > 1) begin
      cfg.mode = FOUR_PORTS;
      run(81);
      cfg.mode = TWO_PORTS;
      run(37);
      cfg.mode = FOUR_PORTS;
      run(9);
      cfg.mode = TWO_PORTS;
      run(50);
      expect_count("mode switches", mode_switches, 4);
    end else begin
      cfg.mode = MODE_8X25G;
      run(81);
      cfg.mode = MODE_4X50G;
      run(37);
      cfg.mode = MODE_2X100G;
      run(9);
      cfg.mode = MODE_8X25G;
      run(3);
      cfg.mode = MODE_4X50G;
      run(50);
      expect_count("mode switches", mode_switches, 5);
    end
    for (int unsigned i = 0; i < 200; i++) begin
      @(negedge clk);
      if ($urandom_range(99) < 5) begin
        cfg.mode = random_mode();
      end
    end
    $display("slot sequences: ok, %0d mode switches", mode_switches);
  endtask

  // Nothing before init_done: no slot, pulses ignored and flagged as early
  task automatic test_init();
    start(FOUR_PORTS, 1'b0);
    extra_percent = 200;
    run(100);
    if (early_count[port_of(3)] == 0) begin
      fail("no early credit pulse seen");
    end
    expect_count("slots before init", slots[port_of(0)], 0);
    cfg.init_done = 1'b1;
    extra_percent = 0;
    run(20);
    expect_count("first port's slots after init", slots[port_of(0)], 5);
    $display("before init: ok, %0d early pulses on port %0d", early_count[port_of(3)], port_of(3));
  endtask

  // Depth reached exactly without returns, extra pulses ignored
  task automatic test_depth();
    start(TWO_PORTS, 1'b1);
    cfg.credit_depth[port_of(0)] = CREDIT_W'(5);
    cfg.credit_depth[port_of(1)] = CREDIT_W'(1);
    emit_percent = 100;
    run(60);
    expect_count("cells to the first port against depth 5", emitted[port_of(0)], 5);
    expect_count("cells to the second port against depth 1", emitted[port_of(1)], 1);
    return_percent = 100;
    run(1);
    return_percent = 0;
    run(10);
    expect_count("cells to the first port after one return", emitted[port_of(0)], 6);
    emit_percent   = 0;
    return_percent = 100;
    run(20);
    extra_percent = 300;
    run(100);
    if (over_count[port_of(0)] == 0 || over_count[port_of(1)] == 0) begin
      fail("extra credit pulses not flagged");
    end
    $display("credit depth: ok");
  endtask

  // Random emission, returns, extra pulses, depth and enable changes
  task automatic test_random(input breakout_e m);
    start(m, 1'b1);
    emit_percent   = 70;
    return_percent = 30;
    extra_percent  = 5;
    idle_percent   = 80;
    idle_hold      = 1'b0;
    for (int unsigned i = 0; i < 6000; i++) begin
      @(negedge clk);
      if ($urandom_range(99) < 2) begin
        cfg.credit_depth[$urandom_range(NUM_PORTS-1)] = CREDIT_W'($urandom_range(24));
      end
      if ($urandom_range(99) < 2) begin
        cfg.port_enable[$urandom_range(NUM_PORTS-1)] ^= 1'b1;
      end
    end
    $display("random credits in %0d-port mode: ok, %0d cells on port %0d", ports_in_mode(m),
             emitted[port_of(0)], port_of(0));
  endtask

  // Drained: two idle cycles in a row with nothing outstanding
  task automatic test_drained();
    start(MOST_PORTS, 1'b1);
    emit_percent = 100;
    run(40);
    emit_percent = 0;
    next_adm_idle = '1;
    next_queues_empty = '1;
    next_sched_idle = '1;
    next_deq_idle = '1;
    next_repl_idle = '1;
    run(20);
    expect_count("drained cycles of the third port with cells out", drained_cycles[port_of(2)], 0);
    return_percent = 100;
    run(40);
    if (drained_cycles[port_of(2)] == 0) begin
      fail("third port not drained after every credit came back");
    end
    next_sched_idle[port_of(BUSY_PORT)] = 1'b0;
    run(3);
    drained_cycles[port_of(BUSY_PORT)] = 0;
    run(20);
    expect_count("drained cycles of a port whose scheduler is busy", drained_cycles[port_of(
                 BUSY_PORT)], 0);
    $display("drained: ok");
  endtask

  // Reset in mid-traffic clears the counts, and a pulse in the first cycle after it
  task automatic test_reset();
    start(FOUR_PORTS, 1'b1);
    emit_percent = 100;
    run(30);
    @(negedge clk);
    rst_n = 1'b0;
    emit_percent = 0;
    run(2);
    clear_stats();
    reset_pulse = 1'b1;
    run(1);
    reset_pulse = 1'b0;
    rst_n = 1'b1;
    run(20);
    if (over_count[port_of(0)] == 0) begin
      fail("pulse after reset not flagged");
    end
    $display("reset in traffic: ok");
  endtask

  initial begin
    done = 1'b0;
    test_init();
    test_sequences();
    test_depth();
    test_drained();
    test_reset();
    if (LANES > 1) begin
      test_random(MODE_4X100G);
      test_random(MODE_8X50G);
    end else begin
      test_random(MODE_2X100G);
      test_random(MODE_4X50G);
      test_random(MODE_8X25G);
    end
    done = 1'b1;
  end

endmodule
