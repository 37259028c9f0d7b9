// PFC generator.
// Every priority group keeps an XOFF state, evaluated from admission's arrival counts and
// from a scan that reads one group per cycle, so each group is seen at least once every 64
// cycles. The inputs are registered and the rule is applied in the next cycle, together
// with the port's pause vector, its send pulse and its refresh timer, so an arrival reaches
// the outputs two cycles after its decision, and the two lanes' arrivals of one cycle are
// applied together. A commit that changes a port's quanta or refresh period sends a frame
// at once while any priority of the port is in XOFF.
module ltm_pfc_gen
  import ltm_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    output logic             [NUM_PORTS*NUM_PRIS-1:0] pfc_xoff,
    output logic             [         NUM_PORTS-1:0] pfc_send,
    output logic             [NUM_PORTS*QUANTA_W-1:0] pfc_quanta,
           ltm_pfc_if.pfc                             pfc,
           ltm_thresh_if.pfc                          thresh,
           ltm_cfg_if.pfc                             cfg
);

  localparam logic [REFRESH_W-1:0] ELAPSED_MAX = '1;

  // Shared id room below which a group pauses, and at which it may resume
  localparam ids_t ID_ROOM_XOFF = ids_t'(NUM_PORTS);
  localparam ids_t ID_ROOM_XON = ids_t'(2 * NUM_PORTS);

  typedef struct packed {
    occ_t shared;
    occ_t headroom;
    occ_t limit;
    ids_t ids;
    ids_t id_room;
    ids_t id_headroom;
  } counts_t;

  typedef struct packed {
    logic    valid;
    group_t  group;
    counts_t counts;
  } sample_t;

  sample_t [             LANES-1:0] arrivals;
  sample_t                          scan;
  logic    [        NUM_GROUPS-1:0] xoff_state;
  logic    [         REFRESH_W-1:0] elapsed     [NUM_PORTS];
  logic    [         REFRESH_W-1:0] refresh_last[NUM_PORTS];

  logic                             scan_xoff;
  logic                             scan_xon;
  logic    [        NUM_GROUPS-1:0] xoff_next;
  logic    [NUM_PORTS*NUM_PRIS-1:0] vector_next;
  logic    [         NUM_PORTS-1:0] send_next;

  // XOFF and XON terms of one sample. A limit of all ones is no limit, because a real
  // limit that large is above every count the group can reach.
  function automatic logic rule_xoff(input counts_t counts);
    logic at_limit;
    logic short_of_ids;
    at_limit = counts.limit != '1 && counts.shared >= counts.limit;
    short_of_ids = counts.ids != '0 && counts.id_room < ID_ROOM_XOFF;
    return counts.headroom != '0 || (counts.shared != '0 && at_limit) ||
        counts.id_headroom != '0 || short_of_ids;
  endfunction

  function automatic logic rule_xon(input counts_t counts, input occ_t hyst);
    logic [OCC_W:0] with_hyst;
    with_hyst = {1'b0, counts.shared} + {1'b0, hyst};
    return counts.headroom == '0
           && (counts.shared == '0 || counts.limit == '1 || with_hyst < {1'b0, counts.limit})
           && counts.id_headroom == '0 && (counts.ids == '0 || counts.id_room >= ID_ROOM_XON);
  endfunction

  // Arrival of one lane over the state so far. The lanes of one cycle never carry the same
  // group, so their order does not matter.
  function automatic logic [NUM_GROUPS-1:0] after_arrival(input logic [NUM_GROUPS-1:0] next,
                                                          input logic [NUM_GROUPS-1:0] state,
                                                          input sample_t arrival, input occ_t hyst);
    logic arrival_xoff;
    logic arrival_xon;
    arrival_xoff = rule_xoff(arrival.counts);
    arrival_xon  = rule_xon(arrival.counts, hyst);
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      if (arrival.valid && arrival.group == group_t'(g)) begin
        next[g] = arrival_xoff || (state[g] && !arrival_xon);
      end
    end
    return next;
  endfunction

  // Scan pointer, one group per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pfc.scan_group <= '0;
    end else begin
      pfc.scan_group <= pfc.scan_group + 1'b1;
    end
  end

  // Input registers
  // Admission answers the scan from its counter registers, before this cycle's charges,
  // so an arrival of the same group is newer and wins in the rule stage.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrivals <= '0;
      scan     <= '0;
    end else begin
      for (int unsigned l = 0; l < LANES; l++) begin
        arrivals[l].valid <= pfc.arr_valid[l];
        arrivals[l].group <= pfc.arr_group[l];
        arrivals[l].counts <= '{
            shared: pfc.arr_shared[l],
            headroom: pfc.arr_headroom[l],
            limit: pfc.arr_limit[l],
            ids: pfc.arr_ids[l],
            id_room: pfc.arr_id_room[l],
            id_headroom: pfc.arr_id_headroom[l]
        };
      end
      scan.valid <= 1'b1;
      scan.group <= pfc.scan_group;
      scan.counts <= '{
          shared: pfc.scan_shared,
          headroom: pfc.scan_headroom,
          limit: pfc.scan_limit,
          ids: pfc.scan_ids,
          id_room: pfc.scan_id_room,
          id_headroom: pfc.scan_id_headroom
      };
    end
  end

  // Rule, an arrival wins over the scan of its group
  always_comb begin
    scan_xoff = rule_xoff(scan.counts);
    scan_xon  = rule_xon(scan.counts, thresh.g_hyst[scan.group]);

    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      xoff_next[g] = xoff_state[g];
      if (scan.valid && scan.group == group_t'(g)) begin
        xoff_next[g] = scan_xoff || (xoff_state[g] && !scan_xon);
      end
    end

    for (int unsigned l = 0; l < LANES; l++) begin
      xoff_next =
          after_arrival(xoff_next, xoff_state, arrivals[l], thresh.g_hyst[arrivals[l].group]);
    end
  end

  // Pause vectors and send pulses
  // The pfc_xoff register holds the vector of the last pulse, because the vector only
  // changes together with a pulse.
  // A commit that changes a port's quanta or period resends its frame at once, because the
  // partner keeps the last frame's quanta and a longer period could outlast them. In the
  // commit cycle the quanta register still holds the old live value.
  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      logic [NUM_PRIS-1:0] vector;
      logic                changed;
      logic                due;
      logic                renew;
      vector = xoff_next[p*NUM_PRIS+:NUM_PRIS] & thresh.lossless[p];
      changed = vector != pfc_xoff[p*NUM_PRIS+:NUM_PRIS];
      due = vector != '0 && elapsed[p] >= thresh.pfc_refresh[p];
      renew = vector != '0 && thresh.commit
          && (thresh.pfc_quanta[p] != pfc_quanta[p*QUANTA_W+:QUANTA_W]
              || thresh.pfc_refresh[p] != refresh_last[p]);
      vector_next[p*NUM_PRIS+:NUM_PRIS] = vector;
      send_next[p] = changed || due || renew;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xoff_state <= '0;
      pfc_xoff   <= '0;
      pfc_send   <= '0;
    end else begin
      xoff_state <= xoff_next;
      pfc_xoff   <= vector_next;
      pfc_send   <= send_next;
    end
  end

  // Refresh timers, cycles since the port's last pulse
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      elapsed <= '{default: '0};
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (send_next[p]) begin
          elapsed[p] <= REFRESH_W'(1);
        end else if (elapsed[p] != ELAPSED_MAX) begin
          elapsed[p] <= elapsed[p] + 1'b1;
        end
      end
    end
  end

  // Quanta and status, low during reset like every PFC output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pfc_quanta <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        pfc_quanta[p*QUANTA_W+:QUANTA_W] <= thresh.pfc_quanta[p];
      end
    end
  end

  // Live refresh periods of the last cycle, to see a commit change them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refresh_last <= '{default: '0};
    end else begin
      refresh_last <= thresh.pfc_refresh;
    end
  end

  assign cfg.pfc_xoff = pfc_xoff;

endmodule
