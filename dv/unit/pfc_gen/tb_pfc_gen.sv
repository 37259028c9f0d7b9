// PFC generator against the testbench's own model of the pause rule
module tb_pfc_gen;
  import ltm_pkg::*;

  // Admission decides a packet three cycles after its first beat, and the block must
  // show the pause within eight, so its own part may take five at most.
  localparam int unsigned DECISION_DELAY = 3;
  localparam int unsigned ARRIVAL_BOUND = 8;
  localparam int unsigned OUTPUT_LATENCY = 2;
  localparam int unsigned SCAN_BOUND = 72;
  localparam int unsigned NO_LIMIT = (1 << OCC_W) - 1;
  localparam int unsigned MAX_COUNT = NUM_CELLS;
  localparam int unsigned RESET_REFRESH = 65536;
  localparam int unsigned MAX_IDS = NUM_REPLICAS;
  localparam int unsigned ID_ROOM_XOFF = 8;
  localparam int unsigned ID_ROOM_XON = 16;
  // Partner's pause quantum in cycles, about 25 Gb/s
  localparam int unsigned QUANTUM_CYCLES = 8;

  typedef struct {
    bit          valid;
    int unsigned group;
    int unsigned shared;
    int unsigned headroom;
    int unsigned limit;
    int unsigned ids;
    int unsigned id_room;
    int unsigned id_headroom;
  } sample_t;

  logic                          clk = 1'b0;
  logic                          rst_n = 1'b0;
  logic [NUM_PORTS*NUM_PRIS-1:0] pfc_xoff;
  logic [         NUM_PORTS-1:0] pfc_send;
  logic [NUM_PORTS*QUANTA_W-1:0] pfc_quanta;

  always #1 clk = ~clk;

  ltm_pfc_if pfc ();
  ltm_thresh_if thresh ();
  ltm_cfg_if cfg ();

  ltm_pfc_gen u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .pfc_xoff  (pfc_xoff),
      .pfc_send  (pfc_send),
      .pfc_quanta(pfc_quanta),
      .pfc       (pfc.pfc),
      .thresh    (thresh.pfc),
      .cfg       (cfg.pfc)
  );

  // Admission's counter registers as the scan reads them
  int unsigned                          cnt_shared      [NUM_GROUPS];
  int unsigned                          cnt_headroom    [NUM_GROUPS];
  int unsigned                          cnt_limit       [NUM_GROUPS];
  int unsigned                          cnt_ids         [NUM_GROUPS];
  int unsigned                          cnt_id_room     [NUM_GROUPS];
  int unsigned                          cnt_id_headroom [NUM_GROUPS];

  // Settings, shadow and live
  int unsigned                          shadow_hyst     [NUM_GROUPS];
  bit          [          NUM_PRIS-1:0] shadow_lossless [ NUM_PORTS];
  int unsigned                          shadow_quanta   [ NUM_PORTS];
  int unsigned                          shadow_refresh  [ NUM_PORTS];
  int unsigned                          live_hyst       [NUM_GROUPS];
  bit          [          NUM_PRIS-1:0] live_lossless   [ NUM_PORTS];
  int unsigned                          live_quanta     [ NUM_PORTS];
  int unsigned                          live_refresh    [ NUM_PORTS];
  bit                                   commit_request;

  // Requests of the directed cases for the next cycle, one per lane
  sample_t                              arrival_request [     LANES];

  // Random traffic
  bit                                   random_on;
  int unsigned                          arrival_percent;
  int unsigned                          depart_percent;
  int unsigned                          hot_groups      [         $];

  // Model
  int unsigned                          cycle;
  bit                                   state           [NUM_GROUPS];
  bit          [          NUM_PRIS-1:0] sent            [ NUM_PORTS];
  int unsigned                          last_pulse      [ NUM_PORTS];
  sample_t                              arrival_last    [     LANES];
  sample_t                              scan_last;
  sample_t                              arrival_now     [     LANES];
  int unsigned                          scan_expect;
  logic        [        NUM_GROUPS-1:0] xoff_expect;
  logic        [         NUM_PORTS-1:0] send_expect;
  logic        [NUM_PORTS*QUANTA_W-1:0] quanta_expect;

  // Cycles for which a group has met the XON rule with no arrival
  int unsigned                          xon_run         [NUM_GROUPS];

  // Statistics
  int unsigned                          pulses;
  int unsigned                          refresh_pulses;
  int unsigned                          xoff_rises;
  int unsigned                          xon_falls;
  int unsigned                          stale_scans;
  int unsigned                          commits;
  int unsigned                          id_xoffs;
  int unsigned                          renewals;
  int unsigned                          pair_arrivals;

  // Ports whose quanta or period the commit of this cycle changed
  bit          [         NUM_PORTS-1:0] renew;

  task automatic fail(input string text);
    $fatal(1, "FAIL cycle %0d: %s", cycle, text);
  endtask

  function automatic bit ids_xoff(input sample_t s);
    return s.id_headroom > 0 || (s.ids > 0 && s.id_room < ID_ROOM_XOFF);
  endfunction

  function automatic bit rule_xoff(input sample_t s);
    return s.headroom > 0 || (s.shared > 0 && s.limit != NO_LIMIT && s.shared >= s.limit) ||
        ids_xoff(s);
  endfunction

  function automatic bit rule_xon(input sample_t s, input int unsigned hyst);
    return s.headroom == 0 && (s.shared == 0 || s.limit == NO_LIMIT || s.shared + hyst < s.limit)
        && s.id_headroom == 0 && (s.ids == 0 || s.id_room >= ID_ROOM_XON);
  endfunction

  function automatic sample_t counters_of(input int unsigned g);
    sample_t s;
    s.valid = 1'b1;
    s.group = g;
    s.shared = cnt_shared[g];
    s.headroom = cnt_headroom[g];
    s.limit = cnt_limit[g];
    s.ids = cnt_ids[g];
    s.id_room = cnt_id_room[g];
    s.id_headroom = cnt_id_headroom[g];
    return s;
  endfunction

  function automatic bit [NUM_PRIS-1:0] vector_of(input int unsigned p);
    bit [NUM_PRIS-1:0] v;
    for (int unsigned i = 0; i < NUM_PRIS; i++) begin
      v[i] = state[p*NUM_PRIS+i] && live_lossless[p][i];
    end
    return v;
  endfunction

  // Settings onto the interface
  task automatic drive_settings();
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      thresh.g_hyst[g] = occ_t'(live_hyst[g]);
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      thresh.lossless[p] = live_lossless[p];
      thresh.pfc_quanta[p] = QUANTA_W'(live_quanta[p]);
      thresh.pfc_refresh[p] = REFRESH_W'(live_refresh[p]);
    end
  endtask

  task automatic settings_default();
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      shadow_hyst[g] = 0;
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      shadow_lossless[p] = '0;
      shadow_quanta[p]   = 16'hffff;
      shadow_refresh[p]  = RESET_REFRESH;
    end
    live_hyst = shadow_hyst;
    live_lossless = shadow_lossless;
    live_quanta = shadow_quanta;
    live_refresh = shadow_refresh;
    thresh.commit = 1'b0;
    drive_settings();
  endtask

  task automatic counters_clear();
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      cnt_shared[g] = 0;
      cnt_headroom[g] = 0;
      cnt_limit[g] = NO_LIMIT;
      cnt_ids[g] = 0;
      cnt_id_room[g] = MAX_IDS;
      cnt_id_headroom[g] = 0;
    end
  endtask

  task automatic drive_arrival(input int unsigned lane, input sample_t s);
    pfc.arr_valid[lane] = s.valid;
    pfc.arr_group[lane] = group_t'(s.group);
    pfc.arr_shared[lane] = occ_t'(s.shared);
    pfc.arr_headroom[lane] = occ_t'(s.headroom);
    pfc.arr_limit[lane] = occ_t'(s.limit);
    pfc.arr_ids[lane] = ids_t'(s.ids);
    pfc.arr_id_room[lane] = ids_t'(s.id_room);
    pfc.arr_id_headroom[lane] = ids_t'(s.id_headroom);
  endtask

  // Whether an arrival of any lane carries group g
  function automatic bit arrives(input sample_t lanes[LANES], input int unsigned g);
    foreach (lanes[l]) begin
      if (lanes[l].valid && lanes[l].group == g) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic drive_scan(input sample_t s);
    pfc.scan_shared = occ_t'(s.shared);
    pfc.scan_headroom = occ_t'(s.headroom);
    pfc.scan_limit = occ_t'(s.limit);
    pfc.scan_ids = ids_t'(s.ids);
    pfc.scan_id_room = ids_t'(s.id_room);
    pfc.scan_id_headroom = ids_t'(s.id_headroom);
  endtask

  // Model state right after reset, with the outputs of the first cycle out of reset, when
  // the quanta register still holds its reset value
  task automatic model_reset();
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      state[g]   = 1'b0;
      xon_run[g] = 0;
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      sent[p] = '0;
      last_pulse[p] = 0;
    end
    foreach (arrival_last[l]) arrival_last[l] = '{default: 0};
    scan_last   = '{default: 0};
    scan_expect = 0;
    xoff_expect = '0;
    send_expect = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      quanta_expect[p*QUANTA_W+:QUANTA_W] = '0;
    end
  endtask

  task automatic check_outputs();
    if (pfc.scan_group !== group_t'(scan_expect)) begin
      fail($sformatf("scan group %0d, expected %0d", pfc.scan_group, scan_expect));
    end
    if (pfc_xoff !== xoff_expect) begin
      fail($sformatf("pfc_xoff %h, expected %h", pfc_xoff, xoff_expect));
    end
    if (cfg.pfc_xoff !== xoff_expect) begin
      fail($sformatf("status XOFF %h, expected %h", cfg.pfc_xoff, xoff_expect));
    end
    if (pfc_send !== send_expect) begin
      fail($sformatf("pfc_send %b, expected %b", pfc_send, send_expect));
    end
    if (pfc_quanta !== quanta_expect) begin
      fail($sformatf("pfc_quanta %h, expected %h", pfc_quanta, quanta_expect));
    end

    // A group that met the XON rule for the whole scan bound has no pause left
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      if (xon_run[g] >= SCAN_BOUND && pfc_xoff[g]) begin
        fail($sformatf("group %0d still in XOFF %0d cycles after meeting XON", g, xon_run[g]));
      end
    end
  endtask

  // Random counter changes: one group loses a few cells, and now and then a limit moves
  task automatic random_departures();
    if ($urandom_range(99) < depart_percent) begin
      int unsigned g;
      int unsigned cells;
      g = hot_groups[$urandom_range(hot_groups.size()-1)];
      cells = $urandom_range(8, 1);
      if (cnt_headroom[g] >= cells) begin
        cnt_headroom[g] -= cells;
      end else begin
        cells -= cnt_headroom[g];
        cnt_headroom[g] = 0;
        cnt_shared[g]   = (cnt_shared[g] > cells) ? cnt_shared[g] - cells : 0;
      end
    end
    if ($urandom_range(99) < 2) begin
      int unsigned g;
      g = hot_groups[$urandom_range(hot_groups.size()-1)];
      cnt_limit[g] = ($urandom_range(9) == 0) ? NO_LIMIT : $urandom_range(160);
    end

    // Replica ids come back one per pop, headroom first, and the room moves with the shared
    // ids or with a new limit
    if ($urandom_range(99) < depart_percent) begin
      int unsigned g;
      g = hot_groups[$urandom_range(hot_groups.size()-1)];
      repeat ($urandom_range(
          2, 1
      )) begin
        if (cnt_id_headroom[g] > 0) begin
          cnt_id_headroom[g]--;
        end else if (cnt_ids[g] > 0) begin
          cnt_ids[g]--;
          cnt_id_room[g]++;
        end
      end
    end
    if ($urandom_range(99) < 2) begin
      int unsigned g;
      g = hot_groups[$urandom_range(hot_groups.size()-1)];
      cnt_id_room[g] = $urandom_range(40);
    end
  endtask

  // A random packet after its charge: shared while it fits under the limit, headroom
  // otherwise, and now and then lower counts as when a reversal lands in the same cycle
  function automatic sample_t random_arrival(input int excluded);
    sample_t s;
    int unsigned cells;
    int unsigned others[$];
    if (excluded < 0) begin
      s = counters_of(hot_groups[$urandom_range(hot_groups.size()-1)]);
    end else begin
      others = hot_groups.find(g) with (g != excluded);
      if (others.size() == 0) return '{default: 0};
      s = counters_of(others[$urandom_range(others.size()-1)]);
    end
    cells = ($urandom_range(3) == 0) ? $urandom_range(36, 1) : $urandom_range(4, 1);
    if ($urandom_range(19) == 0) begin
      s.headroom = 0;
      s.shared   = $urandom_range(s.shared);
    end else if (s.limit == NO_LIMIT || s.shared + cells <= s.limit) begin
      s.shared += cells;
    end else begin
      s.headroom += cells;
    end
    if (s.shared > MAX_COUNT) s.shared = MAX_COUNT;
    if (s.headroom > MAX_COUNT) s.headroom = MAX_COUNT;

    // Half the packets are multicast with R ids: shared while they fit the room, else
    // headroom
    if ($urandom_range(1) == 0) begin
      int unsigned replicas;
      replicas = $urandom_range(NUM_PORTS, 2);
      if (replicas <= s.id_room) begin
        s.ids += replicas;
        s.id_room -= replicas;
      end else begin
        s.id_headroom += replicas;
      end
      if (s.ids > MAX_IDS) s.ids = MAX_IDS;
      if (s.id_headroom > MAX_IDS) s.id_headroom = MAX_IDS;
    end
    return s;
  endfunction

  task automatic random_settings();
    int unsigned p;
    p = $urandom_range(NUM_PORTS - 1);
    case ($urandom_range(
        4
    ))
      0: begin
        shadow_lossless[p] = '0;
        repeat ($urandom_range(4)) shadow_lossless[p][$urandom_range(NUM_PRIS-1)] = 1'b1;
      end
      1: shadow_refresh[p] = ($urandom_range(7) == 0) ? 1 : $urandom_range(300, 1);
      2: shadow_quanta[p] = $urandom_range(16'hffff);
      3: begin
        shadow_refresh[p] = $urandom_range(300, 1);
        shadow_quanta[p]  = $urandom_range(16'hffff);
      end
      default: begin
        repeat (8) shadow_hyst[$urandom_range(NUM_GROUPS-1)] = $urandom_range(60);
      end
    endcase
    commit_request = 1'b1;
  endtask

  // One cycle, run at the falling edge: check the outputs, land last cycle's charge, drive
  // this cycle's settings, arrival and scan answer, and apply the rule to last cycle's
  // samples with this cycle's settings, giving the outputs of the next cycle.
  task automatic step_body();
    sample_t                  scan_now;
    bit      [NUM_GROUPS-1:0] next_xoff;

    check_outputs();

    foreach (arrival_last[l]) begin
      if (arrival_last[l].valid) begin
        cnt_shared[arrival_last[l].group]      = arrival_last[l].shared;
        cnt_headroom[arrival_last[l].group]    = arrival_last[l].headroom;
        cnt_ids[arrival_last[l].group]         = arrival_last[l].ids;
        cnt_id_room[arrival_last[l].group]     = arrival_last[l].id_room;
        cnt_id_headroom[arrival_last[l].group] = arrival_last[l].id_headroom;
      end
    end
    if (random_on) begin
      random_departures();
      if ($urandom_range(999) < 3) random_settings();
    end

    thresh.commit = 1'b0;
    renew = '0;
    if (commit_request) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        renew[p] = shadow_quanta[p] != live_quanta[p] || shadow_refresh[p] != live_refresh[p];
      end
      live_hyst = shadow_hyst;
      live_lossless = shadow_lossless;
      live_quanta = shadow_quanta;
      live_refresh = shadow_refresh;
      drive_settings();
      thresh.commit  = 1'b1;
      commit_request = 1'b0;
      commits++;
      for (int unsigned g = 0; g < NUM_GROUPS; g++) xon_run[g] = 0;
    end

    arrival_now = arrival_request;
    foreach (arrival_request[l]) arrival_request[l] = '{default: 0};
    if (!arrival_now[0].valid && random_on && $urandom_range(99) < arrival_percent) begin
      arrival_now[0] = random_arrival(-1);
    end
    // Lanes after the first take another group than lane 0 in the same cycle
    for (int unsigned l = 1; l < LANES; l++) begin
      if (!arrival_now[l].valid && random_on && $urandom_range(99) < arrival_percent) begin
        arrival_now[l] = random_arrival(arrival_now[0].valid ? int'(arrival_now[0].group) : -1);
      end
      if (arrival_now[0].valid && arrival_now[l].valid) pair_arrivals++;
    end
    foreach (arrival_now[l]) drive_arrival(l, arrival_now[l]);

    scan_now = counters_of(scan_expect);
    drive_scan(scan_now);
    if (arrives(arrival_now, scan_expect)) stale_scans++;

    // Rule on last cycle's samples. A scan of the group that an arrival charged in the
    // same cycle read the counts before that charge, so only the arrival counts.
    for (int unsigned g = 0; g < NUM_GROUPS; g++) next_xoff[g] = state[g];
    if (scan_last.valid && !arrives(arrival_last, scan_last.group)) begin
      if (ids_xoff(scan_last) && !state[scan_last.group]) id_xoffs++;
      if (rule_xoff(scan_last)) next_xoff[scan_last.group] = 1'b1;
      else if (rule_xon(scan_last, live_hyst[scan_last.group])) next_xoff[scan_last.group] = 1'b0;
    end
    foreach (arrival_last[l]) begin
      if (arrival_last[l].valid) begin
        if (ids_xoff(arrival_last[l]) && !state[arrival_last[l].group]) id_xoffs++;
        if (rule_xoff(arrival_last[l])) next_xoff[arrival_last[l].group] = 1'b1;
        else if (rule_xon(arrival_last[l], live_hyst[arrival_last[l].group]))
          next_xoff[arrival_last[l].group] = 1'b0;
      end
    end
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      if (next_xoff[g] && !state[g]) xoff_rises++;
      if (!next_xoff[g] && state[g]) xon_falls++;
      state[g] = next_xoff[g];
    end

    // Outputs of the next cycle
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      bit [NUM_PRIS-1:0] v;
      bit changed;
      bit refresh;
      v = vector_of(p);
      changed = v != sent[p];
      refresh = v != '0 && cycle + 1 - last_pulse[p] >= live_refresh[p];
      xoff_expect[p*NUM_PRIS+:NUM_PRIS] = v;
      send_expect[p] = changed || refresh || (renew[p] && v != '0);
      if (send_expect[p]) begin
        sent[p] = v;
        last_pulse[p] = cycle + 1;
        pulses++;
        if (!changed && refresh) refresh_pulses++;
        if (!changed && !refresh) renewals++;
      end
      quanta_expect[p*QUANTA_W+:QUANTA_W] = QUANTA_W'(live_quanta[p]);
    end

    // XON rule met with no arrival, on the counts the scan reads now
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      if (arrives(arrival_now, g) || !rule_xon(counters_of(g), live_hyst[g])) begin
        xon_run[g] = 0;
      end else begin
        xon_run[g]++;
      end
    end

    arrival_last = arrival_now;
    scan_last = scan_now;
    scan_expect = (scan_expect + 1) % NUM_GROUPS;
  endtask

  task automatic step();
    @(negedge clk);
    cycle++;
    step_body();
  endtask

  task automatic run(input int unsigned cycles);
    repeat (cycles) step();
  endtask

  // Reset with the settings and counters back at their reset values
  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    random_on = 1'b0;
    commit_request = 1'b0;
    foreach (arrival_request[l]) arrival_request[l] = '{default: 0};
    counters_clear();
    settings_default();
    for (int unsigned l = 0; l < LANES; l++) drive_arrival(l, '{default: 0});
    drive_scan(counters_of(0));
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    cycle++;
    model_reset();
    step_body();
  endtask

  // Settings helpers, each applied by a commit in the next cycle
  task automatic set_group(input int unsigned g, input int unsigned hyst);
    shadow_hyst[g] = hyst;
    commit_request = 1'b1;
  endtask

  task automatic set_port(input int unsigned p, input bit [NUM_PRIS-1:0] lossless,
                          input int unsigned refresh);
    shadow_lossless[p] = lossless;
    shadow_refresh[p] = refresh;
    commit_request = 1'b1;
  endtask

  task automatic arrive(input int unsigned g, input int unsigned shared,
                        input int unsigned headroom);
    arrival_request[0] = counters_of(g);
    arrival_request[0].shared = shared;
    arrival_request[0].headroom = headroom;
    step();
  endtask

  task automatic arrive_ids(input int unsigned g, input int unsigned ids,
                            input int unsigned id_room, input int unsigned id_headroom);
    arrival_request[0] = counters_of(g);
    arrival_request[0].ids = ids;
    arrival_request[0].id_room = id_room;
    arrival_request[0].id_headroom = id_headroom;
    step();
  endtask

  // Two-lane build: one arrival on each lane in the same cycle
  task automatic arrive_lanes(input int unsigned g0, input int unsigned headroom0,
                              input int unsigned g1, input int unsigned headroom1);
    arrival_request[0] = counters_of(g0);
    arrival_request[0].headroom = headroom0;
    arrival_request[LANES-1] = counters_of(g1);
    arrival_request[LANES-1].headroom = headroom1;
    step();
  endtask

  // Steps until the next cycle's scan reads group g
  task automatic step_to_scan(input int unsigned g);
    step();
    while (scan_expect != g) step();
  endtask

  // Direct checks on top of the model
  task automatic expect_bit(input int unsigned g, input bit value, input string what);
    if (pfc_xoff[g] !== value) fail($sformatf("%s: group %0d pfc_xoff %b", what, g, pfc_xoff[g]));
  endtask

  task automatic wait_bit(input int unsigned g, input bit value, input int unsigned limit,
                          input string what);
    int unsigned waited;
    waited = 0;
    while (pfc_xoff[g] !== value) begin
      if (waited == limit)
        fail($sformatf("%s: group %0d not %b after %0d cycles", what, g, value, limit));
      step();
      waited++;
    end
  endtask

  task automatic hold_bit(input int unsigned g, input bit value, input int unsigned cycles,
                          input string what);
    repeat (cycles) begin
      step();
      expect_bit(g, value, what);
    end
  endtask

  // An arrival's pause is seen exactly OUTPUT_LATENCY cycles after its decision
  task automatic expect_arrival_latency(input int unsigned g, input string what);
    int unsigned port;
    port = g / NUM_PRIS;
    for (int unsigned c = 1; c <= OUTPUT_LATENCY; c++) begin
      step();
      if (c < OUTPUT_LATENCY && pfc_xoff[g]) fail($sformatf("%s: pause early", what));
    end
    expect_bit(g, 1'b1, what);
    if (!pfc_send[port]) fail($sformatf("%s: no pause frame with the XOFF", what));
  endtask

  // SR-1: an empty group returns to XON although its limit is below its hysteresis
  task automatic test_sr1();
    reset_dut();
    set_port(0, 8'h01, RESET_REFRESH);
    set_group(0, 36);
    cnt_limit[0] = 31;
    run(2);
    arrive(0, 40, 0);
    expect_arrival_latency(0, "SR-1 XOFF");
    cnt_shared[0] = 10;
    hold_bit(0, 1'b1, 200, "SR-1 between limit and hysteresis");
    cnt_shared[0] = 0;
    wait_bit(0, 1'b0, SCAN_BOUND, "SR-1 empty group");
    if (!pfc_send[0] || pfc_xoff[7:0] != '0) fail("SR-1: no XON frame");
    $display("SR-1: ok");
  endtask

  // DR-10: headroom in use holds XOFF while shared is below the limit
  task automatic test_dr10();
    reset_dut();
    set_port(1, 8'h02, RESET_REFRESH);
    set_group(9, 20);
    cnt_limit[9] = 100;
    run(2);
    arrive(9, 60, 5);
    expect_arrival_latency(9, "DR-10 XOFF");
    hold_bit(9, 1'b1, 200, "DR-10 headroom in use");
    cnt_headroom[9] = 0;
    cnt_shared[9]   = 90;
    hold_bit(9, 1'b1, 200, "DR-10 inside the hysteresis");
    cnt_shared[9] = 79;
    wait_bit(9, 1'b0, SCAN_BOUND, "DR-10 headroom empty");
    $display("DR-10: ok");
  endtask

  // No limit: full shared count with the largest hysteresis still returns to XON
  task automatic test_no_limit();
    reset_dut();
    set_port(4, 8'h04, RESET_REFRESH);
    set_group(34, MAX_COUNT);
    run(2);
    arrive(34, MAX_COUNT, 1);
    expect_arrival_latency(34, "XOFF by headroom without a limit");
    hold_bit(34, 1'b1, 100, "headroom in use without a limit");
    cnt_headroom[34] = 0;
    wait_bit(34, 1'b0, SCAN_BOUND, "full group without a limit");
    $display("no limit: ok");
  endtask

  // An arrival and a stale scan of the same group in one cycle
  task automatic test_stale_scan();
    reset_dut();
    set_port(2, 8'h08, RESET_REFRESH);
    set_group(19, 10);
    cnt_limit[19] = 40;
    run(2);

    // Empty counters in the scan, XOFF by the arrival
    step_to_scan(19);
    arrive(19, 45, 0);
    expect_arrival_latency(19, "stale scan under an XOFF arrival");
    hold_bit(19, 1'b1, 100, "XOFF after the stale scan");

    // Counts over the limit in the scan, XON by an arrival after a reversal
    step_to_scan(19);
    arrive(19, 5, 0);
    run(OUTPUT_LATENCY);
    expect_bit(19, 1'b0, "stale scan under an XON arrival");

    // Empty counts in the scan, an arrival that keeps XOFF
    arrive(19, 45, 0);
    run(OUTPUT_LATENCY);
    expect_bit(19, 1'b1, "XOFF again");
    step_to_scan(19);
    cnt_shared[19] = 0;
    arrive(19, 35, 0);
    run(OUTPUT_LATENCY);
    expect_bit(19, 1'b1, "stale XON scan under a keeping arrival");
    $display("stale scan: ok");
  endtask

  // Refresh while XOFF holds, exactly every period, and a new period by commit
  task automatic test_refresh();
    int unsigned last;
    int unsigned seen;
    reset_dut();
    set_port(2, 8'h10, 100);
    run(2);
    arrive(20, 0, 1);
    expect_arrival_latency(20, "refresh XOFF");
    last = cycle;
    seen = 0;
    repeat (1000) begin
      step();
      if (pfc_send[2]) begin
        if (cycle - last != 100) fail($sformatf("refresh after %0d cycles", cycle - last));
        last = cycle;
        seen++;
      end
    end
    if (seen != 10) fail($sformatf("%0d refreshes in 1000 cycles", seen));

    // A shorter period applies at once, one cycle is every cycle
    set_port(2, 8'h10, 37);
    run(40);
    last = cycle;
    repeat (200) begin
      step();
      if (pfc_send[2]) last = cycle;
      if (cycle - last > 37) fail("no refresh within 37 cycles");
    end
    set_port(2, 8'h10, 1);
    run(2);
    repeat (20) begin
      step();
      if (!pfc_send[2]) fail("no refresh with a period of one cycle");
    end
    $display("refresh: ok");
  endtask

  // XON frame when the vector returns to zero, then silence
  task automatic test_xon_frame();
    reset_dut();
    set_port(5, 8'h81, 50);
    run(2);
    arrive(40, 0, 3);
    arrive(47, 0, 2);
    run(OUTPUT_LATENCY + 100);
    cnt_headroom[40] = 0;
    wait_bit(40, 1'b0, SCAN_BOUND, "first priority XON");
    if (!pfc_send[5] || pfc_xoff[47:40] != 8'h80) fail("no frame for the partial XON");
    cnt_headroom[47] = 0;
    wait_bit(47, 1'b0, SCAN_BOUND, "last priority XON");
    if (!pfc_send[5] || pfc_xoff[47:40] != '0) fail("no XON frame");
    repeat (500) begin
      step();
      if (pfc_send[5]) fail("frame with an empty vector");
    end
    $display("XON frame: ok");
  endtask

  // Lossless mask changes while a group is in XOFF
  task automatic test_mask_change();
    reset_dut();
    set_port(3, 8'h00, RESET_REFRESH);
    run(2);
    arrive(30, 0, 4);
    repeat (OUTPUT_LATENCY + 20) begin
      step();
      if (pfc_xoff != '0 || pfc_send != '0) fail("pause of a lossy priority");
    end
    set_port(3, 8'h40, RESET_REFRESH);
    step();
    step();
    expect_bit(30, 1'b1, "mask set in XOFF");
    if (!pfc_send[3]) fail("no frame when the mask was set");
    set_port(3, 8'h41, RESET_REFRESH);
    repeat (10) begin
      step();
      if (pfc_send[3]) fail("frame for a mask change of an XON priority");
    end
    set_port(3, 8'h01, RESET_REFRESH);
    step();
    step();
    expect_bit(30, 1'b0, "mask cleared in XOFF");
    if (!pfc_send[3]) fail("no frame when the mask was cleared");
    $display("mask change: ok");
  endtask

  // Quanta follow the live set one cycle later
  task automatic test_quanta();
    reset_dut();
    for (int unsigned p = 0; p < NUM_PORTS; p++) shadow_quanta[p] = 16'h1000 + p;
    commit_request = 1'b1;
    step();
    step();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (pfc_quanta[p*QUANTA_W+:QUANTA_W] !== QUANTA_W'(16'h1000 + p)) fail("quanta not applied");
    end
    $display("quanta: ok");
  endtask

  // A reset clears every pause
  task automatic test_reset_clears();
    reset_dut();
    set_port(6, 8'hff, 30);
    run(2);
    for (int unsigned i = 0; i < NUM_PRIS; i++) arrive(48 + i, 0, 1);
    run(OUTPUT_LATENCY);
    if (pfc_xoff[55:48] != 8'hff) fail("not every priority paused");
    reset_dut();
    run(200);
    if (pfc_xoff != '0) fail("pause left after reset");
    $display("reset: ok");
  endtask

  // Replica ids: id headroom in use and a shared id room under 8 pause, and the group resumes
  // once the headroom is empty and the room is 16 or more
  task automatic test_ids();
    reset_dut();
    set_port(3, 8'h22, RESET_REFRESH);
    run(2);

    arrive_ids(25, 40, 8, 0);
    run(OUTPUT_LATENCY + 100);
    expect_bit(25, 1'b0, "id room of 8");
    arrive_ids(25, 41, 7, 0);
    expect_arrival_latency(25, "id room of 7");
    cnt_id_room[25] = 15;
    hold_bit(25, 1'b1, 200, "id room inside the hysteresis");
    cnt_id_room[25] = 16;
    wait_bit(25, 1'b0, SCAN_BOUND, "id room of 16");

    // No ids held: a room of 0 alone never pauses
    cnt_ids[25] = 0;
    cnt_id_room[25] = 0;
    arrive_ids(25, 0, 0, 0);
    hold_bit(25, 1'b0, 200, "no ids with no room");

    // Id headroom, with the shared ids and the cells all clear
    arrive_ids(29, 0, 100, 6);
    expect_arrival_latency(29, "id headroom");
    cnt_id_headroom[29] = 1;
    hold_bit(29, 1'b1, 200, "one id in headroom");
    cnt_id_headroom[29] = 0;
    wait_bit(29, 1'b0, SCAN_BOUND, "id headroom empty");

    // Cells and ids both hold XOFF, and only the last to clear releases it
    set_group(29, 0);
    cnt_limit[29] = 50;
    run(2);
    arrive(29, 60, 0);
    expect_arrival_latency(29, "cells over the limit");
    cnt_ids[29] = 10;
    cnt_id_room[29] = 3;
    cnt_shared[29] = 10;
    hold_bit(29, 1'b1, 200, "ids short with cells clear");
    cnt_id_room[29] = 20;
    wait_bit(29, 1'b0, SCAN_BOUND, "ids and cells clear");

    // An arrival that takes the room from 16 to 8 keeps the pause off, one more takes it
    cnt_ids[29] = 2;
    cnt_id_room[29] = 16;
    run(2);
    arrive_ids(29, 10, 8, 0);
    run(OUTPUT_LATENCY + 10);
    expect_bit(29, 1'b0, "room down to 8");
    arrive_ids(29, 12, 6, 0);
    expect_arrival_latency(29, "room down to 6");
    $display("ids: ok");
  endtask

  // The frame of a commit comes one cycle after the commit pulse, which is two after the
  // COMMIT write's access cycle at the top level
  task automatic expect_commit_frame(input int unsigned p, input string what);
    step();
    if (pfc_send[p]) fail($sformatf("%s: frame before the commit", what));
    step();
    if (!pfc_send[p]) fail($sformatf("%s: no frame one cycle after the commit", what));
    if (pfc_quanta[p*QUANTA_W+:QUANTA_W] !== QUANTA_W'(live_quanta[p]))
      fail($sformatf("%s: frame with quanta %h", what, pfc_quanta[p*QUANTA_W+:QUANTA_W]));
  endtask

  task automatic expect_no_frame(input int unsigned p, input int unsigned cycles,
                                 input string what);
    repeat (cycles) begin
      step();
      if (pfc_send[p]) fail($sformatf("%s: frame on port %0d", what, p));
    end
  endtask

  task automatic expect_refresh_after(input int unsigned p, input int unsigned period,
                                      input string what);
    int unsigned from;
    from = cycle;
    step();
    while (!pfc_send[p]) begin
      if (cycle - from > period) fail($sformatf("%s: no refresh within %0d cycles", what, period));
      step();
    end
    if (cycle - from != period)
      fail($sformatf(
           "%s: refresh %0d cycles after the commit frame, period %0d", what, cycle - from, period
           ));
  endtask

  // A commit of new quanta or a new period resends a paused port's frame at once and restarts
  // its period. A commit that changes neither, or a port in XON, sends nothing of its own.
  task automatic test_commit_frame();
    reset_dut();
    set_port(2, 8'h10, 1000);
    set_port(4, 8'h01, 1000);
    run(2);
    arrive(20, 0, 1);
    expect_arrival_latency(20, "commit frame XOFF");
    run(300);

    shadow_quanta[2] = 16'h0100;
    commit_request   = 1'b1;
    expect_commit_frame(2, "new quanta");
    expect_refresh_after(2, 1000, "new quanta");
    run(500);

    shadow_quanta[2]  = 16'hff00;
    shadow_refresh[2] = 3000;
    commit_request    = 1'b1;
    expect_commit_frame(2, "both raised");
    expect_refresh_after(2, 3000, "both raised");
    run(2990);

    // Lowered period just before the refresh falls due
    shadow_refresh[2] = 700;
    commit_request = 1'b1;
    expect_commit_frame(2, "period lowered");
    expect_refresh_after(2, 700, "period lowered");

    // Values written back, a hysteresis change and new quanta of a port in XON
    run(100);
    commit_request = 1'b1;
    expect_no_frame(2, 50, "values written back");
    set_group(20, 5);
    expect_no_frame(2, 50, "hysteresis only");
    shadow_quanta[4] = 16'h0042;
    shadow_refresh[4] = 10;
    commit_request = 1'b1;
    expect_no_frame(4, 200, "port in XON");

    // A commit that also clears the mask sends the XON frame
    shadow_quanta[2] = 16'h0007;
    shadow_lossless[2] = '0;
    commit_request = 1'b1;
    expect_commit_frame(2, "mask cleared");
    if (pfc_xoff[23:16] != '0) fail("mask cleared: vector not zero");
    expect_no_frame(2, 800, "mask cleared");
    $display("commit frame: ok");
  endtask

  // A partner that holds each frame's pause for its quanta. Every change between two pairs
  // whose period is below the pause time, at any point of the period, in one commit or in
  // two with the quanta raised first, keeps it paused.
  task automatic partner_run(input int unsigned p, input int unsigned cycles,
                             inout int unsigned pause_until);
    repeat (cycles) begin
      step();
      if (pfc_send[p]) begin
        pause_until = cycle + pfc_quanta[p*QUANTA_W+:QUANTA_W] * QUANTUM_CYCLES;
      end else if (pfc_xoff[p*NUM_PRIS+:NUM_PRIS] != '0 && cycle >= pause_until) begin
        fail($sformatf("partner's pause on port %0d lapsed at cycle %0d", p, pause_until));
      end
    end
  endtask

  task automatic test_no_lapse();
    int unsigned pause_until;
    int unsigned low_quanta  [3] = '{100, 60, 300};
    int unsigned low_refresh [3] = '{500, 400, 2000};
    int unsigned high_quanta [3] = '{1000, 800, 700};
    int unsigned high_refresh[3] = '{5000, 6000, 5000};
    reset_dut();
    shadow_quanta[6] = low_quanta[0];
    set_port(6, 8'h0c, low_refresh[0]);
    run(2);
    arrive(50, 0, 2);
    run(OUTPUT_LATENCY);
    pause_until = cycle + low_quanta[0] * QUANTUM_CYCLES;
    for (int unsigned trial = 0; trial < 12; trial++) begin
      int unsigned pair;
      int unsigned offset;
      pair = trial % 3;
      offset = (trial < 3) ? low_refresh[pair] - 1 : $urandom_range(low_refresh[pair] - 1);
      shadow_quanta[6] = low_quanta[pair];
      shadow_refresh[6] = low_refresh[pair];
      commit_request = 1'b1;
      partner_run(6, 2 * low_refresh[pair], pause_until);
      while (!pfc_send[6]) partner_run(6, 1, pause_until);
      partner_run(6, offset, pause_until);

      // Raise in one commit, or the quanta first and the period a few cycles later
      shadow_quanta[6] = high_quanta[pair];
      if (trial % 2 == 0) begin
        commit_request = 1'b1;
        partner_run(6, $urandom_range(20, 2), pause_until);
      end
      shadow_refresh[6] = high_refresh[pair];
      commit_request = 1'b1;
      partner_run(6, 2 * high_refresh[pair] + 10, pause_until);

      // Lower in one commit, or the period first
      offset = $urandom_range(high_refresh[pair] - 1);
      partner_run(6, offset, pause_until);
      shadow_refresh[6] = low_refresh[pair];
      if (trial % 2 == 1) begin
        commit_request = 1'b1;
        partner_run(6, $urandom_range(20, 2), pause_until);
      end
      shadow_quanta[6] = low_quanta[pair];
      commit_request   = 1'b1;
      partner_run(6, 2 * low_refresh[pair], pause_until);
    end
    if (pfc_xoff[55:48] != 8'h04) fail("no lapse: port 6 left XOFF");
    $display("no lapse: ok");
  endtask

  // Both lanes' arrivals of one cycle reach the outputs together and on time, whatever the
  // other lane carries, and a lane-1 arrival wins over a stale scan of its group
  task automatic test_two_lanes();
    reset_dut();
    set_port(2, 8'h08, RESET_REFRESH);
    set_port(5, 8'h02, RESET_REFRESH);
    run(2);

    // XOFF on both lanes, ports 2 and 5
    arrive_lanes(19, 3, 41, 1);
    for (int unsigned c = 1; c <= OUTPUT_LATENCY; c++) begin
      step();
      if (c < OUTPUT_LATENCY && (pfc_xoff[19] || pfc_xoff[41])) fail("two lanes: pause early");
    end
    expect_bit(19, 1'b1, "two lanes, lane 0");
    expect_bit(41, 1'b1, "two lanes, lane 1");
    if (!pfc_send[2] || !pfc_send[5]) fail("two lanes: a frame missing");

    // XON on lane 1 and XOFF on lane 0 in one cycle, on the same port
    set_port(2, 8'h18, RESET_REFRESH);
    run(2);
    cnt_headroom[19] = 0;
    arrive_lanes(20, 2, 19, 0);
    run(OUTPUT_LATENCY);
    expect_bit(20, 1'b1, "lane 0 XOFF beside a lane 1 XON");
    expect_bit(19, 1'b0, "lane 1 XON beside a lane 0 XOFF");
    if (!pfc_send[2] || pfc_xoff[23:16] != 8'h10) fail("two lanes: wrong frame on port 2");

    // A lane-1 arrival over a stale scan of the same group
    cnt_headroom[41] = 0;
    step_to_scan(41);
    arrive_lanes(20, 2, 41, 4);
    run(OUTPUT_LATENCY);
    expect_bit(41, 1'b1, "lane 1 arrival over a stale scan");
    hold_bit(41, 1'b1, 100, "lane 1 XOFF after the stale scan");
    $display("two lanes: ok");
  endtask

  task automatic test_random(input int unsigned cycles, input int unsigned groups);
    reset_dut();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      shadow_lossless[p] = 8'h0f << (p % 5);
      shadow_refresh[p]  = $urandom_range(300, 1);
      shadow_quanta[p]   = $urandom_range(16'hffff);
    end
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      shadow_hyst[g] = $urandom_range(40);
      cnt_limit[g]   = ($urandom_range(7) == 0) ? NO_LIMIT : $urandom_range(120, 10);
      cnt_id_room[g] = $urandom_range(40);
    end
    commit_request = 1'b1;
    hot_groups.delete();
    repeat (groups) hot_groups.push_back($urandom_range(NUM_GROUPS - 1));
    // The same arrival rate in total, shared by the lanes
    arrival_percent = 30 / LANES;
    depart_percent = 60;
    random_on = 1'b1;
    run(cycles);
    random_on = 1'b0;
    $display("random over %0d groups: ok, %0d cycles", groups, cycles);
  endtask

  initial begin
    if (DECISION_DELAY + OUTPUT_LATENCY > ARRIVAL_BOUND) $fatal(1, "FAIL: arrival bound");
    cycle = 0;
    pulses = 0;
    refresh_pulses = 0;
    xoff_rises = 0;
    xon_falls = 0;
    stale_scans = 0;
    commits = 0;
    id_xoffs = 0;
    renewals = 0;
    pair_arrivals = 0;

    test_sr1();
    test_dr10();
    test_no_limit();
    test_stale_scan();
    test_refresh();
    test_xon_frame();
    test_mask_change();
    test_quanta();
    test_reset_clears();
    test_ids();
    test_commit_frame();
    test_no_lapse();
    if (LANES > 1) test_two_lanes();
    test_random(20000, 64);
    test_random(20000, 6);
    test_random(20000, 2);

    $display(
        "%0d pulses (%0d refreshes, %0d after commits), %0d XOFF and %0d XON changes, %0d stale scans, %0d commits, %0d XOFF by ids",
        pulses, refresh_pulses, renewals, xoff_rises, xon_falls, stale_scans, commits, id_xoffs);
    if (refresh_pulses == 0 || renewals < 20 || xoff_rises < 100 || xon_falls < 100 ||
        stale_scans == 0 || id_xoffs < 100) begin
      fail("random traffic missed a case");
    end
    if (LANES > 1) begin
      $display("%0d cycles with arrivals on both lanes", pair_arrivals);
      if (pair_arrivals < 1000) fail("random traffic made too few arrivals on both lanes");
    end
    $display("PASS");
    $finish;
  end

endmodule
