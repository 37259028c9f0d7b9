// Event counters and sticky status bits of the register block
module ltm_csr_events
  import ltm_pkg::*;
#(
    parameter int unsigned NUM_COUNTERS = 17,
    parameter int unsigned INT_W = 13,
    parameter int unsigned COUNT_W = 32
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic [    LANES-1:0][ADM_EV_W-1:0] adm_event,
    input  logic [ LANE_COUNT_W-1:0]            rel_early,
    input  logic [NUM_PORTS-1:0]               credit_early,
    input  logic [NUM_PORTS-1:0]               credit_over,
    input  logic [   HALVES-1:0]               age_event,
    input  logic                               storm_event,
    input  logic                               init_done,
    input  logic                               pool_empty,
    input  logic                               clear_valid,
    input  logic [    INT_W-1:0]               clear_mask,
    output logic [    INT_W-1:0]               int_status,
    output logic [  COUNT_W-1:0]               count       [NUM_COUNTERS]
);

  // Counters 0 to 9 follow the first admission events, the later events come after the two
  // pulse counters so the register offsets of the first twelve stay put, then aged packets
  // and the watchdog's drops. The two-lane build adds wrong-lane drops at the end.
  localparam int unsigned FIRST_EVENTS = 10;
  localparam int unsigned CNT_REL_EARLY = FIRST_EVENTS;
  localparam int unsigned CNT_CREDIT_EARLY = FIRST_EVENTS + 1;
  localparam int unsigned CNT_LOSSLESS_DROP = 12;
  localparam int unsigned CNT_ECN_MARK = 13;
  localparam int unsigned CNT_ECN_DROP = 14;
  localparam int unsigned CNT_AGED = 15;
  localparam int unsigned CNT_WD_DROP = 16;
  localparam int unsigned CNT_WRONG_LANE = 17;
  localparam int unsigned INCR_W = $clog2(NUM_PORTS + 1);
  localparam int unsigned EVENT_W = $clog2(ADM_EV_W);

  // Admission event of the watchdog's drops, counted once admission reports it
  localparam int unsigned EVENT_WD_DROP = 13;

  // Status bit positions
  localparam int unsigned INT_POOL_EXHAUSTED = 0;
  localparam int unsigned INT_NO_SOP = 1;
  localparam int unsigned INT_SOP_INSIDE = 2;
  localparam int unsigned INT_CELL_COUNT = 3;
  localparam int unsigned INT_BAD_LEN = 4;
  localparam int unsigned INT_EMPTY_MASK = 5;
  localparam int unsigned INT_PORT_DOWN = 6;
  localparam int unsigned INT_MCAST = 7;
  localparam int unsigned INT_CREDIT_OVER = 8;
  localparam int unsigned INT_REL_EARLY = 9;
  localparam int unsigned INT_CREDIT_EARLY = 10;
  localparam int unsigned INT_LOSSLESS_DROP = 11;
  localparam int unsigned INT_STORM = 12;
  localparam int unsigned INT_WRONG_LANE = 13;

  function automatic logic [INCR_W-1:0] ones(input logic [NUM_PORTS-1:0] bits);
    logic [INCR_W-1:0] total;
    total = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      total = total + INCR_W'(bits[p]);
    end
    return total;
  endfunction

  // Event inputs, registered once at the unit boundary
  logic [    LANES-1:0][ADM_EV_W-1:0] adm_event_q;
  logic [ LANE_COUNT_W-1:0]            rel_early_q;
  logic [NUM_PORTS-1:0]               credit_early_q;
  logic                               credit_over_q;
  logic [   HALVES-1:0]               age_event_q;
  logic                               storm_event_q;
  logic                               exhausted_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      adm_event_q    <= '0;
      rel_early_q    <= '0;
      credit_early_q <= '0;
      credit_over_q  <= 1'b0;
      age_event_q    <= '0;
      storm_event_q  <= 1'b0;
      exhausted_q    <= 1'b0;
    end else begin
      adm_event_q    <= adm_event;
      rel_early_q    <= rel_early;
      credit_early_q <= credit_early;
      credit_over_q  <= |credit_over;
      age_event_q    <= age_event;
      storm_event_q  <= storm_event;
      exhausted_q    <= init_done && pool_empty;
    end
  end

  // An admission event counted over the lanes, and seen on any lane
  function automatic logic [INCR_W-1:0] lanes_with(input logic [LANES-1:0][ADM_EV_W-1:0] events,
                                                   input logic [EVENT_W-1:0] event_bit);
    logic [INCR_W-1:0] total;
    total = '0;
    for (int unsigned l = 0; l < LANES; l++) begin
      total = total + INCR_W'(events[l][event_bit]);
    end
    return total;
  endfunction

  function automatic logic any_lane(input logic [LANES-1:0][ADM_EV_W-1:0] events,
                                    input logic [EVENT_W-1:0] event_bit);
    logic seen;
    seen = 1'b0;
    for (int unsigned l = 0; l < LANES; l++) begin
      seen = seen | events[l][event_bit];
    end
    return seen;
  endfunction

  // Increment per counter
  logic [INCR_W-1:0] increment[NUM_COUNTERS];

  logic [INCR_W-1:0] wd_drop;
  logic [INCR_W-1:0] aged;
  logic [INCR_W-1:0] wrong_lane_drops;
  logic [INT_W-1:0] wrong_lane_bit;

  if (ADM_EV_W > EVENT_WD_DROP) begin : g_wd_drop
    assign wd_drop = lanes_with(adm_event_q, EVENT_W'(EVENT_WD_DROP));
  end else begin : g_no_wd_drop
    assign wd_drop = '0;
  end

  always_comb begin
    aged = '0;
    for (int unsigned h = 0; h < HALVES; h++) begin
      aged = aged + INCR_W'(age_event_q[h]);
    end
  end

  // Wrong-lane drops have a counter and a status bit only where there are two lanes
  if (LANES > 1) begin : g_wrong_lane
    always_comb begin
      wrong_lane_drops = lanes_with(adm_event_q, EVENT_W'(EV_WRONG_LANE));
      wrong_lane_bit = '0;
      wrong_lane_bit[INT_WRONG_LANE] = any_lane(adm_event_q, EVENT_W'(EV_WRONG_LANE));
    end
  end else begin : g_one_lane
    assign wrong_lane_drops = '0;
    assign wrong_lane_bit   = '0;
  end

  always_comb begin
    for (int unsigned e = 0; e < FIRST_EVENTS; e++) begin
      increment[e] = lanes_with(adm_event_q, EVENT_W'(e));
    end
    increment[CNT_REL_EARLY]     = INCR_W'(rel_early_q);
    increment[CNT_CREDIT_EARLY]  = ones(credit_early_q);
    increment[CNT_LOSSLESS_DROP] = lanes_with(adm_event_q, EVENT_W'(EV_LOSSLESS));
    increment[CNT_ECN_MARK]      = lanes_with(adm_event_q, EVENT_W'(EV_ECN_MARK));
    increment[CNT_ECN_DROP]      = lanes_with(adm_event_q, EVENT_W'(EV_ECN_DROP));
    increment[CNT_AGED]          = aged;
    increment[CNT_WD_DROP]       = wd_drop;
    for (int unsigned i = CNT_WRONG_LANE; i < NUM_COUNTERS; i++) begin
      increment[i] = wrong_lane_drops;
    end
  end

  // Saturating counters
  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_counter
    logic [COUNT_W:0] sum;

    assign sum = {1'b0, count[i]} + (COUNT_W + 1)'(increment[i]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count[i] <= '0;
      end else if (sum[COUNT_W]) begin
        count[i] <= '1;
      end else begin
        count[i] <= sum[COUNT_W-1:0];
      end
    end
  end

  // Sticky status, a new event wins over a clear in the same cycle
  logic [INT_W-1:0] set_bits;
  logic [INT_W-1:0] clear_bits;

  always_comb begin
    set_bits                     = wrong_lane_bit;
    set_bits[INT_POOL_EXHAUSTED] = exhausted_q;
    set_bits[INT_NO_SOP]         = any_lane(adm_event_q, EVENT_W'(EV_NO_SOP));
    set_bits[INT_SOP_INSIDE]     = any_lane(adm_event_q, EVENT_W'(EV_SOP_INSIDE));
    set_bits[INT_CELL_COUNT]     = any_lane(adm_event_q, EVENT_W'(EV_CELL_COUNT));
    set_bits[INT_BAD_LEN]        = any_lane(adm_event_q, EVENT_W'(EV_BAD_LEN));
    set_bits[INT_EMPTY_MASK]     = any_lane(adm_event_q, EVENT_W'(EV_EMPTY_MASK));
    set_bits[INT_PORT_DOWN]      = any_lane(adm_event_q, EVENT_W'(EV_PORT_DOWN));
    set_bits[INT_MCAST]          = any_lane(adm_event_q, EVENT_W'(EV_MCAST));
    set_bits[INT_CREDIT_OVER]    = credit_over_q;
    set_bits[INT_REL_EARLY]      = |rel_early_q;
    set_bits[INT_CREDIT_EARLY]   = |credit_early_q;
    set_bits[INT_LOSSLESS_DROP]  = any_lane(adm_event_q, EVENT_W'(EV_LOSSLESS));
    set_bits[INT_STORM]          = storm_event_q;
  end

  assign clear_bits = clear_valid ? clear_mask : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_status <= '0;
    end else begin
      int_status <= (int_status & ~clear_bits) | set_bits;
    end
  end

endmodule
