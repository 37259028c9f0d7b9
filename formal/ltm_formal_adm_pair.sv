// Proof harness of the two-lane admission unit at full size, bound into ltm_admission. The
// properties are those of the bound checkers that every two-lane test runs.
module ltm_formal_adm_pair
  import ltm_pkg::*;
  import ltm_adm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Open admitted packet of each lane's decision stage, charged at its first beat
    input logic   [LANES-1:0]                open,
    input logic   [LANES-1:0]                admitted,
    input logic   [LANES-1:0][NUM_PORTS-1:0] rec_ports,
    input queue_t [LANES-1:0]                rec_queue,
    input group_t [LANES-1:0]                rec_group,
    input cells_t [LANES-1:0]                rec_cells,
    input cells_t [LANES-1:0]                rec_resv,
    input cells_t [LANES-1:0]                rec_over,
    input logic   [LANES-1:0]                rec_multi,
    input logic   [LANES-1:0][          3:0] rec_count,

    // Departures as the counters apply them, one cycle after the ports
    input logic   [   HALVES-1:0]                 pop_valid,
    input queue_t [   HALVES-1:0]                 pop_queue,
    input cells_t [   HALVES-1:0]                 pop_cells,
    input logic   [REL_PORTS-1:0]                 lane_valid,
    input group_t [REL_PORTS-1:0]                 lane_group,
    input logic   [REL_PORTS-1:0]                 lane_resv,
    input logic   [   HALVES-1:0][NUM_GROUPS-1:0] id_pop,

    // Counts
    input occ_t q_resv      [NUM_QUEUES],
    input occ_t q_shared    [NUM_QUEUES],
    input occ_t g_resv      [NUM_GROUPS],
    input occ_t g_shared    [NUM_GROUPS],
    input occ_t g_headroom  [NUM_GROUPS],
    input ids_t shared_ids  [NUM_GROUPS],
    input ids_t headroom_ids[NUM_GROUPS]
);

  // Reset in the first cycle, and after it every input free but for the departures below
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // The queue side pops only appended packets and the cell pool discharges only cells it was
  // sent, so a departure never takes the cells or ids that an open packet holds. Without
  // this the free inputs run a count below zero, where it wraps.
  logic [LANES-1:0] holding;

  assign holding = open & admitted;

  function automatic int open_queue_cells(input queue_t target);
    open_queue_cells = 0;
    for (int unsigned l = 0; l < LANES; l++) begin
      if (holding[l] && rec_ports[l][port_of_queue(target)] &&
          rec_queue[l][CLASS_W-1:0] == target[CLASS_W-1:0]) begin
        open_queue_cells += int'(rec_cells[l]);
      end
    end
  endfunction

  always_comb begin
    for (int unsigned h = 0; h < HALVES; h++) begin
      if (rst_n && pop_valid[h]) begin
        assume (int'(pop_cells[h]) + open_queue_cells(pop_queue[h]) <=
                int'(q_resv[pop_queue[h]]) + int'(q_shared[pop_queue[h]]));
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < REL_PORTS; k++) begin
      int leaving;
      int held;
      group_t g;
      g = lane_group[k];
      leaving = 0;
      for (int unsigned j = 0; j < REL_PORTS; j++) begin
        if (lane_valid[j] && lane_group[j] == g && lane_resv[j] == lane_resv[k]) leaving += 1;
      end
      held = lane_resv[k] ? int'(g_resv[g]) : int'(g_shared[g]) + int'(g_headroom[g]);
      for (int unsigned l = 0; l < LANES; l++) begin
        if (holding[l] && rec_group[l] == g) held -= int'(lane_resv[k] ? rec_resv[l] : rec_over[l]);
      end
      if (rst_n && lane_valid[k]) begin
        assume (leaving <= held);
      end
    end
  end

  always_comb begin
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      int leaving;
      int held;
      leaving = 0;
      for (int unsigned h = 0; h < HALVES; h++) leaving += int'(id_pop[h][g]);
      held = int'(shared_ids[g]) + int'(headroom_ids[g]);
      for (int unsigned l = 0; l < LANES; l++) begin
        if (holding[l] && rec_multi[l] && rec_group[l] == group_t'(g)) held -= int'(rec_count[l]);
      end
      if (rst_n && leaving != 0) begin
        assume (leaving <= held);
      end
    end
  end

endmodule

bind ltm_admission ltm_formal_adm_pair u_formal_adm_pair (
    .clk         (clk),
    .rst_n       (rst_n),
    .open        ({u_pair.g_decide[1].u_decide.open, u_pair.g_decide[0].u_decide.open}),
    .admitted    ({u_pair.g_decide[1].u_decide.admitted, u_pair.g_decide[0].u_decide.admitted}),
    .rec_ports   ({u_pair.g_decide[1].u_decide.rec_ports, u_pair.g_decide[0].u_decide.rec_ports}),
    .rec_queue   ({u_pair.g_decide[1].u_decide.rec_queue, u_pair.g_decide[0].u_decide.rec_queue}),
    .rec_group   ({u_pair.g_decide[1].u_decide.rec_src_port, u_pair.g_decide[1].u_decide.rec_pri,
                   u_pair.g_decide[0].u_decide.rec_src_port, u_pair.g_decide[0].u_decide.rec_pri}),
    .rec_cells   ({u_pair.g_decide[1].u_decide.rec_cells, u_pair.g_decide[0].u_decide.rec_cells}),
    .rec_resv    ({u_pair.g_decide[1].u_decide.rec_resv, u_pair.g_decide[0].u_decide.rec_resv}),
    .rec_over    ({u_pair.g_decide[1].u_decide.rec_over, u_pair.g_decide[0].u_decide.rec_over}),
    .rec_multi   ({u_pair.g_decide[1].u_decide.rec_multi, u_pair.g_decide[0].u_decide.rec_multi}),
    .rec_count   ({u_pair.g_decide[1].u_decide.rec_count, u_pair.g_decide[0].u_decide.rec_count}),
    .pop_valid   (u_counters.pop_valid),
    .pop_queue   (u_counters.pop_queue),
    .pop_cells   (u_counters.pop_cells),
    .lane_valid  (u_counters.lane_valid),
    .lane_group  (u_counters.lane_group),
    .lane_resv   (u_counters.lane_resv),
    .id_pop      (u_ids.pop_onehot),
    .q_resv      (u_counters.q_resv),
    .q_shared    (u_counters.q_shared),
    .g_resv      (u_counters.g_resv),
    .g_shared    (u_counters.g_shared),
    .g_headroom  (u_counters.g_headroom),
    .shared_ids  (u_ids.shared_ids),
    .headroom_ids(u_ids.headroom_ids)
);

// Lane 1's rule, one proof each for the pools, the group limit, the unicast queue limit, the
// replicas' queue limits and the ids
`define LTM_FORMAL_PAIR_CHECK(POOLS_ON, GROUPS_ON, QUEUES_ON, REPLICAS_ON, IDS_ON) \
bind ltm_admission ltm_adm_pair_check #( \
    .AVAILABLE_W(replica.AVAILABLE_W), \
    .POOLS      (POOLS_ON), \
    .GROUPS     (GROUPS_ON), \
    .QUEUES     (QUEUES_ON), \
    .REPLICAS   (REPLICAS_ON), \
    .IDS        (IDS_ON) \
) u_formal_pair_check ( \
    .clk               (clk), \
    .rst_n             (rst_n), \
    .commit            (commit), \
    .before_valid      (lane_s2_valid[0]), \
    .before_sop        (lane_s2[0].beat.sop), \
    .before_drop_event (lane_s2[0].beat.drop_event), \
    .before_len        (lane_s2[0].beat.len), \
    .before_ports      (lane_s2[0].beat.ports), \
    .before_class      (lane_s2[0].beat.dest[2:0]), \
    .before_charge_valid(lane_charge_valid[0]), \
    .before_charge_ports(lane_charge_ports[0]), \
    .before_charge_class(lane_charge_class[0]), \
    .before_charge_over(lane_charge_over[0]), \
    .charge_valid      (lane_charge_valid[1]), \
    .charge_ports      (lane_charge_ports[1]), \
    .charge_class      (lane_charge_class[1]), \
    .charge_resv       (lane_charge_resv[1]), \
    .charge_over       (lane_charge_over[1]), \
    .charge_headroom   (lane_charge_headroom[1]), \
    .charge_egress     (lane_charge_egress[1]), \
    .charge_ids        (lane_charge_ids[1]), \
    .charge_id_headroom(lane_charge_id_headroom[1]), \
    .mcast             (lane_s2[1].beat.mcast), \
    .lossless          (lane_s2[1].beat.setting.lossless), \
    .q_alpha           (lane_s2[1].beat.setting.q_alpha), \
    .mc_alpha          (lane_s2[1].beat.mc_alpha), \
    .g_alpha           (lane_s2[1].beat.setting.g_alpha), \
    .egress_pool       (lane_s2[1].beat.setting.egress_pool), \
    .ingress_pool      (lane_s2[1].beat.setting.ingress_pool), \
    .id_pool           (lane_s2[1].beat.setting.id_pool), \
    .q_shared_all      (u_counters.q_shared), \
    .g_shared_now      (u_counters.g_shared[lane_charge_group[1]]), \
    .egress_total      (u_counters.egress_total), \
    .egress_pending    (u_counters.egress_pending), \
    .ingress_use       (ingress_use), \
    .ids_used          (u_ids.pool_used), \
    .available         (replica.available) \
);

`ifdef PROVE_POOLS
`LTM_FORMAL_PAIR_CHECK(1'b1, 1'b0, 1'b0, 1'b0, 1'b0)
`endif
`ifdef PROVE_GROUPS
`LTM_FORMAL_PAIR_CHECK(1'b0, 1'b1, 1'b0, 1'b0, 1'b0)
`endif
`ifdef PROVE_QUEUES
`LTM_FORMAL_PAIR_CHECK(1'b0, 1'b0, 1'b1, 1'b0, 1'b0)
`endif
`ifdef PROVE_REPLICAS
`LTM_FORMAL_PAIR_CHECK(1'b0, 1'b0, 1'b0, 1'b1, 1'b0)
`endif
`ifdef PROVE_IDS
`LTM_FORMAL_PAIR_CHECK(1'b0, 1'b0, 1'b0, 1'b0, 1'b1)
`endif
`undef LTM_FORMAL_PAIR_CHECK

`ifdef PROVE_READY
bind ltm_admission ltm_adm_lockstep_check #(
    .ORDER(1'b0)
) u_formal_ready_check (
    .clk      (clk),
    .rst_n    (rst_n),
    .enq_valid(enq_valid),
    .enq_ready(enq_ready),
    .commit   (commit),
    .s2_valid (lane_s2_valid),
    .s2_eop   ({lane_s2[1].beat.eop, lane_s2[0].beat.eop}),
    .app_valid({link[1].app_valid, link[0].app_valid})
);
`endif

`ifdef PROVE_ORDER
bind ltm_admission ltm_adm_lockstep_check u_formal_lockstep_check (
    .clk      (clk),
    .rst_n    (rst_n),
    .enq_valid(enq_valid),
    .enq_ready(enq_ready),
    .commit   (commit),
    .s2_valid (lane_s2_valid),
    .s2_eop   ({lane_s2[1].beat.eop, lane_s2[0].beat.eop}),
    .app_valid({link[1].app_valid, link[0].app_valid})
);
`endif
