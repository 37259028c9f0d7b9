// Checker bound into ltm_pfc_gen
module ltm_pfc_gen_check
  import ltm_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic   [NUM_PORTS*NUM_PRIS-1:0] pfc_xoff,
    input logic   [         NUM_PORTS-1:0] pfc_send,
    input logic   [NUM_PORTS*QUANTA_W-1:0] pfc_quanta,
    input group_t                          scan_group,
    input logic   [             LANES-1:0] arr_valid,
    input group_t [             LANES-1:0] arr_group,
    input occ_t   [             LANES-1:0] arr_headroom,
    // The full arrival rule is checked in the two-lane build only
    /* verilator lint_off UNUSEDSIGNAL */
    input occ_t   [             LANES-1:0] arr_shared,
    input occ_t   [             LANES-1:0] arr_limit,
    input ids_t   [             LANES-1:0] arr_ids,
    input ids_t   [             LANES-1:0] arr_id_room,
    input ids_t   [             LANES-1:0] arr_id_headroom,
    input occ_t                            hyst           [NUM_GROUPS],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   [        NUM_GROUPS-1:0] status_xoff,
    input logic   [          NUM_PRIS-1:0] lossless       [ NUM_PORTS],
    input logic   [          QUANTA_W-1:0] quanta         [ NUM_PORTS],
    input logic   [         REFRESH_W-1:0] refresh        [ NUM_PORTS],
    input logic                            commit
);
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam int unsigned SINCE_W = REFRESH_W + 1;
  localparam logic [SINCE_W-1:0] SINCE_MAX = '1;

  logic   rst_n_last;
  logic   commit_last;
  group_t scan_group_last;

  always_ff @(posedge clk) begin
    rst_n_last      <= rst_n;
    commit_last     <= commit;
    scan_group_last <= scan_group;
  end

  a_known :
  assert property (!$isunknown({pfc_xoff, pfc_send, scan_group, status_xoff}));
  a_status :
  assert property (status_xoff == pfc_xoff);

  // The lanes of one cycle never carry the same group
  for (genvar l = 1; l < LANES; l++) begin : g_lane_pair
    a_lanes_apart :
    assert property (arr_valid[0] && arr_valid[l] |-> arr_group[0] != arr_group[l]);
  end

  // An arrival in headroom pauses its lossless group two cycles after its decision, on
  // every lane
  logic [NUM_GROUPS-1:0] lossless_groups;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      lossless_groups[p*NUM_PRIS+:NUM_PRIS] = lossless[p];
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    a_xoff_in_time :
    assert property (arr_valid[l] && arr_headroom[l] != '0 ##1 lossless_groups[$past(
        arr_group[l]
    )] |=> pfc_xoff[$past(
        arr_group[l], 2
    )]);
  end

  // Both arrivals of a cycle take effect two cycles after it, each on its own group, by
  // the XOFF and XON rule of its counts over the state the group had in between. A limit
  // of all ones is no limit. Cycles around a commit are left out, since the hysteresis and
  // the lossless mask may change then.
  if (LANES > 1) begin : g_arrival_rule
    for (genvar l = 0; l < LANES; l++) begin : g_arrival
      logic goes_xoff;
      logic goes_xon;
      logic [OCC_W:0] shared_hyst;
      logic check_last;
      group_t group_last;
      logic xoff_last;
      logic xon_last;
      logic check_rule;
      group_t group_rule;
      logic xoff_rule;
      logic xon_rule;
      logic before_rule;

      assign shared_hyst = {1'b0, arr_shared[l]} + {1'b0, hyst[arr_group[l]]};
      assign goes_xoff = arr_headroom[l] != '0 || arr_id_headroom[l] != '0
          || (arr_shared[l] != '0 && arr_limit[l] != '1 && arr_shared[l] >= arr_limit[l])
          || (arr_ids[l] != '0 && arr_id_room[l] < ids_t'(NUM_PORTS));
      assign goes_xon = arr_headroom[l] == '0 && arr_id_headroom[l] == '0
          && (arr_shared[l] == '0 || arr_limit[l] == '1 || shared_hyst < {1'b0, arr_limit[l]})
          && (arr_ids[l] == '0 || arr_id_room[l] >= ids_t'(2 * NUM_PORTS));

      // The arrival's cycle, then the rule cycle with the group's state before the rule
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          check_last <= 1'b0;
          check_rule <= 1'b0;
        end else begin
          check_last <= arr_valid[l] && !commit;
          check_rule <= check_last && !commit && lossless_groups[group_last];
        end
        group_last  <= arr_group[l];
        xoff_last   <= goes_xoff;
        xon_last    <= goes_xon;
        group_rule  <= group_last;
        xoff_rule   <= xoff_last;
        xon_rule    <= xon_last;
        before_rule <= pfc_xoff[group_last];
      end

      a_arrival_rule :
      assert property (check_rule |-> pfc_xoff[group_rule] == (xoff_rule || (before_rule && !xon_rule)));
    end
  end

  // Every group once per 64 cycles
  a_scan_step :
  assert property (rst_n_last |-> scan_group == scan_group_last + 1'b1);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic [NUM_PRIS-1:0] vector;
    logic [NUM_PRIS-1:0] sent;
    logic [ SINCE_W-1:0] since;
    logic [NUM_PRIS-1:0] lossless_last;
    logic [QUANTA_W-1:0] quanta_last;
    logic [ SINCE_W-1:0] refresh_last;
    logic [QUANTA_W-1:0] quanta_before;
    logic [ SINCE_W-1:0] refresh_before;
    logic                changed;
    logic                due;
    logic                renewed;

    assign vector = pfc_xoff[p*NUM_PRIS+:NUM_PRIS];
    assign changed = vector != sent;
    assign due = vector != '0 && since >= refresh_last;
    assign renewed = vector != '0 && commit_last
        && (quanta_last != quanta_before || refresh_last != refresh_before);

    // Vector of the last pulse and cycles since it
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        sent  <= '0;
        since <= '0;
      end else if (pfc_send[p]) begin
        sent  <= vector;
        since <= SINCE_W'(1);
      end else if (since != SINCE_MAX) begin
        since <= since + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      lossless_last  <= lossless[p];
      quanta_last    <= quanta[p];
      refresh_last   <= SINCE_W'(refresh[p]);
      quanta_before  <= quanta_last;
      refresh_before <= refresh_last;
    end

    // Lossy priorities never pause
    a_lossy_quiet :
    assert property (rst_n_last |-> (vector & ~lossless_last) == '0);

    // A pulse only on a change, a refresh or a commit of new quanta or period, and every
    // change and such commit is sent
    a_send_cause :
    assert property (pfc_send[p] |-> changed || due || renewed);
    a_change_sent :
    assert property (changed |-> pfc_send[p]);
    a_commit_sent :
    assert property (rst_n_last && renewed |-> pfc_send[p]);

    // A port in XOFF is refreshed within its period
    a_refresh :
    assert property (rst_n_last && vector != '0 && !pfc_send[p] |-> since < refresh_last);

    a_quanta :
    assert property (rst_n_last |-> pfc_quanta[p*QUANTA_W+:QUANTA_W] == quanta_last);
  end

endmodule
