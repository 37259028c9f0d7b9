// APB slave rules and register invariants of the configuration block
module ltm_csr_check
  import ltm_pkg::*;
#(
    parameter int unsigned INT_W = 12
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       psel,
    input logic                                       penable,
    input logic                                       pwrite,
    input logic      [  APB_ADDR_W-1:0]               paddr,
    input logic      [  APB_DATA_W-1:0]               pwdata,
    input logic      [APB_DATA_W/8-1:0]               pstrb,
    input logic      [             2:0]               pprot,
    input logic      [  APB_DATA_W-1:0]               prdata,
    input logic                                       pready,
    input logic                                       pslverr,
    input logic                                       irq,
    input breakout_e                                  mode,
    input logic      [   NUM_PORTS-1:0]               port_enable,
    input logic      [   QUANTUM_W-1:0]               quantum,
    input logic      [    CREDIT_W-1:0]               credit_depth[ NUM_PORTS],
    input logic      [    WEIGHT_W-1:0]               weight_m1   [NUM_QUEUES],
    input logic      [       INT_W-1:0]               int_enable,
    input logic      [       INT_W-1:0]               int_status,
    input logic      [       LANES-1:0][ADM_EV_W-1:0] adm_event,
    input logic                                       flush_valid,
    input logic      [   NUM_PORTS-1:0]               drained,
    input logic                                       apply,
    input logic                                       commit_write,

    // Live admission and PFC settings
    input occ_t                    egress_pool,
    input occ_t                    ingress_pool,
    input occ_t                    q_min           [NUM_QUEUES],
    input alpha_t                  q_alpha         [NUM_QUEUES],
    input occ_t                    ecn_kmin        [NUM_QUEUES],
    input occ_t                    ecn_kmax        [NUM_QUEUES],
    input prob_t                   ecn_pmax        [NUM_QUEUES],
    input prob_t                   ecn_slope       [NUM_QUEUES],
    input logic   [NUM_QUEUES-1:0] ecn_enable,
    input logic   [NUM_QUEUES-1:0] ecn_drop,
    input alpha_t                  g_alpha         [NUM_GROUPS],
    input occ_t                    g_headroom      [NUM_GROUPS],
    input occ_t                    g_hyst          [NUM_GROUPS],
    input logic   [  NUM_PRIS-1:0] lossless        [ NUM_PORTS],
    input logic   [  QUANTA_W-1:0] pfc_quanta      [ NUM_PORTS],
    input logic   [ REFRESH_W-1:0] pfc_refresh     [ NUM_PORTS],
    input ids_t                    mc_id_pool,
    input ids_t                    g_mc_id_limit   [NUM_GROUPS],
    input ids_t                    g_mc_id_headroom[NUM_GROUPS],
    input logic                    thresh_commit,

    // Live scheduler, shaper and aging settings
    input logic   [NUM_CLASSES-1:0] strict      [  NUM_PORTS],
    input logic   [     GUAR_W-1:0] guar_bytes  [ NUM_QUEUES],
    input logic   [   PERIOD_W-1:0] guar_period [  NUM_PORTS],
    input rate_t                    q_rate      [ NUM_QUEUES],
    input burst_t                   q_burst     [ NUM_QUEUES],
    input rate_t                    p_rate      [  NUM_PORTS],
    input burst_t                   p_burst     [  NUM_PORTS],
    input logic   [ AGE_TICK_W-1:0] age_tick,
    input logic   [AGE_LIMIT_W-1:0] age_limit   [NUM_CLASSES],
    input logic                     sched_commit
);
  localparam int unsigned MODE_W = unsigned'($bits(breakout_e));

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic setup;
  logic waiting;
  logic done;
  logic refused;

  assign setup = psel && !penable;
  assign waiting = psel && penable && !pready;
  assign done = psel && penable && pready;
  assign refused = done && pslverr;

  logic [APB_ADDR_W+APB_DATA_W+APB_DATA_W/8+3:0] request;
  logic [NUM_PORTS*CREDIT_W-1:0] depths;
  logic [NUM_QUEUES*WEIGHT_W-1:0] weights;
  logic [MODE_W+NUM_PORTS+QUANTUM_W+INT_W+NUM_PORTS*CREDIT_W+NUM_QUEUES*WEIGHT_W-1:0] settings;

  assign request = {paddr, pwrite, pwdata, pstrb, pprot};
  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) depths[p*CREDIT_W+:CREDIT_W] = credit_depth[p];
    for (int unsigned q = 0; q < NUM_QUEUES; q++) weights[q*WEIGHT_W+:WEIGHT_W] = weight_m1[q];
  end

  assign settings = {mode, port_enable, quantum, int_enable, depths, weights};

  // Wait states by address, one for a statistics or group id read and three for the low
  // word of a per-queue counter
  logic [1:0] waits_expected;
  logic [1:0] waits_seen;

  logic       stat_read;
  logic       counter_low_read;

  assign stat_read = !pwrite && paddr[1:0] == 2'b00
      && (paddr[15:11] == 5'b00010 || paddr[15:8] == 8'h2c);
  assign counter_low_read = !pwrite && paddr[1:0] == 2'b00
      && paddr >= 16'h3000 && paddr < 16'h5000 && paddr[6:3] < 4'd11 && !paddr[2];

  always_ff @(posedge clk) begin
    if (setup) begin
      waits_expected <= stat_read ? 2'd1 : counter_low_read ? 2'd3 : 2'd0;
      waits_seen <= '0;
    end else if (waiting) begin
      waits_seen <= waits_seen + 1'b1;
    end
  end

  // Live sets, packed per queue, group, port and class
  localparam int unsigned ADM_QUEUE_W = 3 * OCC_W + ALPHA_W + 2 * PROB_W + 2;
  localparam int unsigned ADM_GROUP_W = ALPHA_W + 2 * OCC_W + 2 * IDS_W;
  localparam int unsigned ADM_PORT_W = NUM_PRIS + QUANTA_W + REFRESH_W;
  localparam int unsigned SCHED_QUEUE_W = GUAR_W + RATE_W + BURST_W;
  localparam int unsigned SCHED_PORT_W = NUM_CLASSES + PERIOD_W + RATE_W + BURST_W;

  logic [NUM_QUEUES-1:0][ADM_QUEUE_W-1:0] adm_queue_live;
  logic [NUM_GROUPS-1:0][ADM_GROUP_W-1:0] adm_group_live;
  logic [NUM_PORTS-1:0][ADM_PORT_W-1:0] adm_port_live;
  logic [NUM_QUEUES-1:0][SCHED_QUEUE_W-1:0] sched_queue_live;
  logic [NUM_PORTS-1:0][SCHED_PORT_W-1:0] sched_port_live;
  logic [NUM_CLASSES-1:0][AGE_LIMIT_W-1:0] age_limit_live;

  always_comb begin
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      adm_queue_live[q] = {
        q_min[q],
        q_alpha[q],
        ecn_kmin[q],
        ecn_kmax[q],
        ecn_pmax[q],
        ecn_slope[q],
        ecn_enable[q],
        ecn_drop[q]
      };
      sched_queue_live[q] = {guar_bytes[q], q_rate[q], q_burst[q]};
    end
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      adm_group_live[g] = {
        g_alpha[g], g_headroom[g], g_hyst[g], g_mc_id_limit[g], g_mc_id_headroom[g]
      };
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      adm_port_live[p]   = {lossless[p], pfc_quanta[p], pfc_refresh[p]};
      sched_port_live[p] = {strict[p], guar_period[p], p_rate[p], p_burst[p]};
    end
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      age_limit_live[c] = age_limit[c];
    end
  end

  // Ports inside the old or the new mode across a mode change
  breakout_e                 last_mode;
  logic                      mode_changed;
  logic      [NUM_PORTS-1:0] changed_ports;

  always_ff @(posedge clk) begin
    last_mode <= mode;
  end

  assign mode_changed  = mode != last_mode;
  assign changed_ports = ports_of_mode(mode) | ports_of_mode(last_mode);

  // Slave side
  a_ready_in_access :
  assert property (pready |-> psel && penable);
  a_error_with_ready :
  assert property (pslverr |-> pready);
  a_wait_bound :
  assert property (waiting |-> waits_seen < waits_expected);
  a_wait_states :
  assert property (done |-> waits_seen == waits_expected);
  a_outputs_known :
  assert property (!$isunknown({pready, pslverr, irq}));
  a_read_data_known :
  assert property (done && !pwrite |-> !$isunknown(prdata));

  // Requester side
  a_access_after_setup :
  assert property (setup |=> psel && penable);
  a_setup_stable :
  assert property (setup |=> $stable(request));
  a_wait_stable :
  assert property (waiting |=> psel && $stable(request));
  a_enable_dropped :
  assert property (done |=> !penable);

  // Register invariants
  a_mode_legal :
  assert property (mode_legal(mode));
  a_quantum_floor :
  assert property (quantum >= QUANTUM_W'(MIN_QUANTUM));
  a_flush_pulse :
  assert property (flush_valid |=> !flush_valid);
  a_id_pool_range :
  assert property (mc_id_pool <= IDS_W'(NUM_REPLICAS));
  a_irq_follows :
  assert property (1'b1 |=> irq == $past(|(int_status & int_enable)));

  // A refused write changes nothing, and a write reaches the shadow sets only through apply
  a_refused_keeps :
  assert property (refused |=> $stable(settings) && !flush_valid && !thresh_commit);
  a_refused_not_applied :
  assert property (refused |-> !apply);
  a_apply_in_access :
  assert property (apply |-> done && pwrite && !pslverr);

  // Live sets change only in the commit cycle, which follows a COMMIT write and lasts one cycle
  a_commit_from_write :
  assert property (commit_write |-> apply);
  a_commit_follows :
  assert property (1'b1 |=> thresh_commit == $past(commit_write));
  a_commit_together :
  assert property (thresh_commit == sched_commit);
  a_commit_pulse :
  assert property (thresh_commit |=> !thresh_commit);
  // A reset also moves the live sets, back to their reset values
  a_adm_live_on_commit :
  assert property (!thresh_commit && $past(
      rst_n
  ) |-> $stable(
      {egress_pool, ingress_pool, mc_id_pool, adm_queue_live, adm_group_live, adm_port_live}
  ));
  a_sched_live_on_commit :
  assert property (!sched_commit && $past(
      rst_n
  ) |-> $stable(
      {sched_queue_live, sched_port_live, age_tick, age_limit_live}
  ));

  // Mode changes and port enables need drained ports, sampled in the setup phase
  a_mode_drained :
  assert property (mode_changed && $past(rst_n) |-> (changed_ports & ~$past(drained, 2)) == '0);

  // An admission event on any lane sets its status bit two cycles later. Bits 1 to 6 follow
  // events 1 to 6, bit 7 multicast drops, bit 11 lossless drops and bit 13 the wrong-lane
  // drops of the two-lane build.
  localparam int unsigned INT_MCAST = 7;
  localparam int unsigned INT_LOSSLESS_DROP = 11;
  localparam int unsigned INT_WRONG_LANE = 13;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    for (genvar e = EV_NO_SOP; e <= EV_PORT_DOWN; e++) begin : g_stream_event
      a_event_status :
      assert property (adm_event[l][e] |-> ##2 int_status[e]);
    end
    a_mcast_status :
    assert property (adm_event[l][EV_MCAST] |-> ##2 int_status[INT_MCAST]);
    a_lossless_status :
    assert property (adm_event[l][EV_LOSSLESS] |-> ##2 int_status[INT_LOSSLESS_DROP]);
    if (INT_W > INT_WRONG_LANE) begin : g_wrong_lane
      a_wrong_lane_status :
      assert property (adm_event[l][EV_WRONG_LANE] |-> ##2 int_status[INT_WRONG_LANE]);
    end
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    a_id_fields_range :
    assert property (g_mc_id_limit[g] <= IDS_W'(NUM_REPLICAS)
        && g_mc_id_headroom[g] <= IDS_W'(NUM_REPLICAS));
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_credit_depth_nonzero :
    assert property (credit_depth[p] != '0);
    a_enable_drained :
    assert property ($rose(port_enable[p]) |-> $past(drained[p], 2));
  end

endmodule
