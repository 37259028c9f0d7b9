// Occupancy counters of admission, per queue and per priority group, all in flops.
// Each entry applies its own charge, reversal, pop and discharges every cycle: subtractions
// first (shared before reserved for a queue, headroom before shared for a group), then the
// charge. A charge or reversal names its class and a mask of ports, one queue for unicast
// and up to eight for multicast. Two read ports give the terms of the counts that a beat
// will see in the decision stage, for its queue, its group and the queue of its class on
// every port, and the threshold checks add them up together with their own sums.
module ltm_adm_counters
  import ltm_pkg::*;
  import ltm_adm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Decision stage, charge and reversal take effect on commit
    input logic                   commit,
    input logic                   charge_valid,
    input logic [  NUM_PORTS-1:0] charge_ports,
    input logic [    CLASS_W-1:0] charge_class,
    input logic [    GROUP_W-1:0] charge_group,
    input logic [PKT_CELLS_W-1:0] charge_resv,
    input logic [PKT_CELLS_W-1:0] charge_over,
    input logic                   charge_headroom,
    input logic [PKT_CELLS_W+3:0] charge_egress,
    input logic                   reverse_valid,
    input logic [  NUM_PORTS-1:0] reverse_ports,
    input logic [    CLASS_W-1:0] reverse_class,
    input logic [NUM_CLASSES-1:0] reverse_class_sel,
    input logic [    GROUP_W-1:0] reverse_group,
    input logic [PKT_CELLS_W-1:0] reverse_cells,
    input logic [PKT_CELLS_W-1:0] reverse_resv,
    input logic [PKT_CELLS_W-1:0] reverse_over,

    // Departures
    ltm_queue_if.adm     queue,
    ltm_discharge_if.adm discharge,

    // Terms of the counts after this cycle with the decision stage committing: the counts
    // now, the cells leaving this cycle and the charge landing
    input  queue_t                   ahead_queue,
    input  logic   [    GROUP_W-1:0] ahead_group,
    input  logic   [ NUM_QUEUES-1:0] ahead_queue_sel,
    input  logic   [ NUM_GROUPS-1:0] ahead_group_sel,
    output occ_t                     ahead_q_resv,
    output occ_t                     ahead_q_shared,
    output logic   [  PKT_CELLS_W:0] ahead_q_leave,
    output logic   [PKT_CELLS_W-1:0] ahead_q_add_resv,
    output logic   [PKT_CELLS_W-1:0] ahead_q_add_shared,
    output occ_t                     ahead_g_shared,
    output occ_t                     ahead_g_headroom,
    output logic   [  PKT_CELLS_W:0] ahead_g_leave,
    output logic   [PKT_CELLS_W-1:0] ahead_g_add_shared,
    output logic   [PKT_CELLS_W-1:0] ahead_g_add_headroom,

    // The queue of the beat's class on every port, for the replica checks
    input  logic [NUM_CLASSES-1:0] ahead_class_sel,
    output occ_t                   ahead_mc_shared    [NUM_PORTS],
    output logic [  PKT_CELLS_W:0] ahead_mc_leave     [NUM_PORTS],
    output logic [PKT_CELLS_W-1:0] ahead_mc_add_shared[NUM_PORTS],

    // The same with the decision stage held, when only departures land
    input  queue_t                   hold_queue,
    input  logic   [    GROUP_W-1:0] hold_group,
    input  logic   [ NUM_QUEUES-1:0] hold_queue_sel,
    input  logic   [ NUM_GROUPS-1:0] hold_group_sel,
    output occ_t                     hold_q_resv,
    output occ_t                     hold_q_shared,
    output logic   [  PKT_CELLS_W:0] hold_q_leave,
    output occ_t                     hold_g_shared,
    output occ_t                     hold_g_headroom,
    output logic   [  PKT_CELLS_W:0] hold_g_leave,
    input  logic   [NUM_CLASSES-1:0] hold_class_sel,
    output occ_t                     hold_mc_shared [NUM_PORTS],
    output logic   [  PKT_CELLS_W:0] hold_mc_leave  [NUM_PORTS],

    // Cell counts of the queue of the parsed beat's class on every port, for its ECN ramps
    input  logic [NUM_CLASSES-1:0] ramp_class_sel,
    output occ_t                   ramp_counts    [NUM_PORTS],

    // Shared pool use, and the terms of the use after this cycle for both read ports. The
    // egress use counts every replica and can pass the cell count's range, so the checks get
    // a copy saturated at its top, which decides the same while the pool fits in the range.
    output occ_t                   egress_use,
    output occ_t                   ingress_use,
    output logic [PKT_CELLS_W+3:0] ahead_e_add,
    output logic [PKT_CELLS_W+3:0] ahead_e_leave,
    output logic [PKT_CELLS_W-1:0] ahead_i_add,
    output logic [  PKT_CELLS_W:0] ahead_i_leave,
    output logic [PKT_CELLS_W+3:0] hold_e_leave,
    output logic [  PKT_CELLS_W:0] hold_i_leave,

    // Group counts for the PFC scan, in the same cycle
    input  logic [GROUP_W-1:0] scan_group,
    output occ_t               scan_shared,
    output occ_t               scan_headroom,

    // Statistics, one cycle after the select. A clear strobe sets the selected watermark
    // to the current count in the cycle its old value is registered.
    input  queue_t               stat_queue,
    input  logic   [GROUP_W-1:0] stat_group,
    input  logic                 stat_q_mark_clear,
    input  logic                 stat_g_mark_clear,
    output occ_t                 stat_q_resv,
    output occ_t                 stat_q_shared,
    output occ_t                 stat_g_resv,
    output occ_t                 stat_g_shared,
    output occ_t                 stat_g_headroom,
    output occ_t                 stat_q_watermark,
    output occ_t                 stat_g_watermark
);

  localparam int unsigned REL_PORTS = 2;
  localparam int unsigned DIFF_W = OCC_W + 1;

  typedef logic [PKT_CELLS_W:0] leave_t;
  typedef logic [PKT_CELLS_W+3:0] pool_leave_t;

  typedef struct packed {
    occ_t resv;
    occ_t shared;
  } queue_occ_t;

  typedef struct packed {
    occ_t shared;
    occ_t headroom;
  } pool_occ_t;

  occ_t   q_resv     [NUM_QUEUES];
  occ_t   q_shared   [NUM_QUEUES];
  occ_t   g_resv     [NUM_GROUPS];
  occ_t   g_shared   [NUM_GROUPS];
  occ_t   g_headroom [NUM_GROUPS];

  // Departures, registered
  logic   pop_valid;
  queue_t pop_queue;
  cells_t pop_cells;
  logic   lane_valid [     REL_PORTS];
  group_t lane_group [     REL_PORTS];
  logic   lane_resv  [     REL_PORTS];

  logic   charge_on;
  logic   reverse_on;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop_valid  <= 1'b0;
      lane_valid <= '{default: 1'b0};
    end else begin
      pop_valid <= queue.done_valid;
      for (int unsigned l = 0; l < REL_PORTS; l++) begin
        lane_valid[l] <= discharge.valid[l];
      end
    end
  end

  always_ff @(posedge clk) begin
    pop_queue <= queue.done_queue;
    pop_cells <= cells_of_len(queue.done_desc.len);
    for (int unsigned l = 0; l < REL_PORTS; l++) begin
      lane_group[l] <= {discharge.tag[l].src_port, discharge.tag[l].pri};
      lane_resv[l]  <= discharge.tag[l].resv;
    end
  end

  // The same departures one-hot by entry, so no decode sits in front of the counter sums
  logic [NUM_QUEUES-1:0] pop_onehot;
  logic [NUM_GROUPS-1:0] lane_onehot[REL_PORTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop_onehot  <= '0;
      lane_onehot <= '{default: '0};
    end else begin
      pop_onehot <= '0;
      if (queue.done_valid) begin
        pop_onehot[queue.done_queue] <= 1'b1;
      end
      for (int unsigned l = 0; l < REL_PORTS; l++) begin
        lane_onehot[l] <= '0;
        if (discharge.valid[l]) begin
          lane_onehot[l][{discharge.tag[l].src_port, discharge.tag[l].pri}] <= 1'b1;
        end
      end
    end
  end

  assign charge_on  = commit && charge_valid;
  assign reverse_on = commit && reverse_valid;

  // Queues that the charge and the reversal of this cycle touch
  function automatic logic [NUM_QUEUES-1:0] queues_of(input logic [NUM_PORTS-1:0] ports,
                                                      input logic [CLASS_W-1:0] class_of);
    queues_of = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      queues_of[{port_t'(p), class_of}] = ports[p];
    end
  endfunction

  logic [NUM_QUEUES-1:0] charge_queues;
  logic [NUM_QUEUES-1:0] reverse_queues;

  assign charge_queues  = queues_of(charge_ports, charge_class);
  assign reverse_queues = queues_of(reverse_ports, reverse_class);

  // Queue view: reversal and pop leave shared first, then the charge lands
  function automatic queue_occ_t queue_apply(input queue_occ_t now, input logic reverse_hit,
                                             input logic pop_hit, input logic charge_hit);
    logic   borrow;
    occ_t   rest;
    cells_t sub_reverse;
    cells_t sub_pop;
    cells_t add_resv;
    cells_t add_shared;
    sub_reverse = reverse_hit ? reverse_cells : '0;
    sub_pop = pop_hit ? pop_cells : '0;
    add_resv = charge_hit ? charge_resv : '0;
    add_shared = charge_hit ? charge_over : '0;
    {borrow, rest} = {1'b0, now.shared} - DIFF_W'(sub_reverse) - DIFF_W'(sub_pop);
    queue_apply.shared = (borrow ? '0 : rest) + OCC_W'(add_shared);
    queue_apply.resv = now.resv + (borrow ? rest : '0) + OCC_W'(add_resv);
  endfunction

  // Group view: untagged cells leave headroom first, then shared
  function automatic pool_occ_t pool_apply(input pool_occ_t now, input logic reverse_hit,
                                           input logic charge_hit, input logic lane0_hit,
                                           input logic lane1_hit);
    logic borrow;
    occ_t rest;
    cells_t sub_over;
    logic [1:0] lanes_over;
    cells_t add_shared;
    cells_t add_headroom;
    sub_over = reverse_hit ? reverse_over : '0;
    lanes_over = 2'(lane0_hit && !lane_resv[0]) + 2'(lane1_hit && !lane_resv[1]);
    add_shared = (charge_hit && !charge_headroom) ? charge_over : '0;
    add_headroom = (charge_hit && charge_headroom) ? charge_over : '0;
    {borrow, rest} = {1'b0, now.headroom} - DIFF_W'(sub_over) - DIFF_W'(lanes_over);
    pool_apply.headroom = (borrow ? '0 : rest) + OCC_W'(add_headroom);
    pool_apply.shared = now.shared + (borrow ? rest : '0) + OCC_W'(add_shared);
  endfunction

  // Group view: tagged cells leave reserved
  function automatic occ_t resv_apply(input occ_t now, input logic reverse_hit,
                                      input logic charge_hit, input logic lane0_hit,
                                      input logic lane1_hit);
    cells_t sub_resv;
    logic [1:0] lanes_resv;
    cells_t add_resv;
    sub_resv   = reverse_hit ? reverse_resv : '0;
    lanes_resv = 2'(lane0_hit && lane_resv[0]) + 2'(lane1_hit && lane_resv[1]);
    add_resv   = charge_hit ? charge_resv : '0;
    return now - OCC_W'(sub_resv) - OCC_W'(lanes_resv) + OCC_W'(add_resv);
  endfunction

  // Counter update. The watermarks take the new counts here, so the counter outputs, which
  // feed the threshold checks, carry no extra load for them.
  occ_t q_mark[NUM_QUEUES];
  occ_t g_mark[NUM_GROUPS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q_resv <= '{default: '0};
      q_shared <= '{default: '0};
      g_resv <= '{default: '0};
      g_shared <= '{default: '0};
      g_headroom <= '{default: '0};
      q_mark <= '{default: '0};
      g_mark <= '{default: '0};
    end else begin
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        queue_occ_t next;
        next = queue_apply(
          '{resv: q_resv[q], shared: q_shared[q]},
          reverse_on && reverse_queues[q],
          pop_onehot[q],
          charge_on && charge_queues[q]
        );
        q_resv[q]   <= next.resv;
        q_shared[q] <= next.shared;
        if ((stat_q_mark_clear && stat_queue == queue_t'(q)) ||
            next.resv + next.shared > q_mark[q]) begin
          q_mark[q] <= next.resv + next.shared;
        end
      end
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        logic reverse_hit;
        logic charge_hit;
        logic lane0_hit;
        logic lane1_hit;
        pool_occ_t next;
        occ_t resv_next;
        reverse_hit = reverse_on && reverse_group == group_t'(g);
        charge_hit = charge_on && charge_group == group_t'(g);
        lane0_hit = lane_onehot[0][g];
        lane1_hit = lane_onehot[1][g];
        next = pool_apply(
          '{shared: g_shared[g], headroom: g_headroom[g]},
          reverse_hit,
          charge_hit,
          lane0_hit,
          lane1_hit
        );
        resv_next = resv_apply(g_resv[g], reverse_hit, charge_hit, lane0_hit, lane1_hit);
        g_resv[g]     <= resv_next;
        g_shared[g]   <= next.shared;
        g_headroom[g] <= next.headroom;
        if ((stat_g_mark_clear && stat_group == group_t'(g)) ||
            resv_next + next.shared + next.headroom > g_mark[g]) begin
          g_mark[g] <= resv_next + next.shared + next.headroom;
        end
      end
    end
  end

  // Untagged lane releases of one group
  function automatic logic [1:0] untagged_lanes(input logic lane0_hit, input logic lane1_hit,
                                                input logic lane0_resv, input logic lane1_resv);
    return 2'(lane0_hit && !lane0_resv) + 2'(lane1_hit && !lane1_resv);
  endfunction

  // Forwarded read terms. The ahead port takes the decision stage's terms without waiting
  // for commit, which keeps commit off this path, and is used only when that stage commits
  // or is empty. The leaving cells are summed beside the counter read.
  logic ahead_reverse_q;
  logic ahead_charge_q;
  logic ahead_reverse_g;
  logic ahead_charge_g;
  logic [1:0] ahead_lanes;
  logic [1:0] hold_lanes;

  // Port bit and class compare rather than a lookup in the decoded queues, which keeps the
  // decode off the threshold path
  function automatic logic names_queue(input logic [NUM_PORTS-1:0] ports,
                                       input logic [CLASS_W-1:0] class_of, input queue_t target);
    return ports[port_of_queue(target)] && class_of == target[CLASS_W-1:0];
  endfunction

  assign ahead_reverse_q = reverse_valid && names_queue(reverse_ports, reverse_class, ahead_queue);
  assign ahead_charge_q = charge_valid && names_queue(charge_ports, charge_class, ahead_queue);
  assign ahead_reverse_g = reverse_valid && reverse_group == ahead_group;
  assign ahead_charge_g = charge_valid && charge_group == ahead_group;
  assign ahead_lanes = untagged_lanes(
      lane_valid[0] && lane_group[0] == ahead_group,
      lane_valid[1] && lane_group[1] == ahead_group,
      lane_resv[0],
      lane_resv[1]
  );
  assign hold_lanes = untagged_lanes(
      lane_valid[0] && lane_group[0] == hold_group,
      lane_valid[1] && lane_group[1] == hold_group,
      lane_resv[0],
      lane_resv[1]
  );

  // The threshold checks read through one-hot selects registered with their beat, which
  // takes the index decode off the longest path of S2
  function automatic occ_t queue_pick(input occ_t counts[NUM_QUEUES],
                                      input logic [NUM_QUEUES-1:0] sel);
    queue_pick = '0;
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      queue_pick = queue_pick | (counts[q] & {OCC_W{sel[q]}});
    end
  endfunction

  function automatic occ_t group_pick(input occ_t counts[NUM_GROUPS],
                                      input logic [NUM_GROUPS-1:0] sel);
    group_pick = '0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      group_pick = group_pick | (counts[g] & {OCC_W{sel[g]}});
    end
  endfunction

  assign ahead_q_resv = queue_pick(q_resv, ahead_queue_sel);
  assign ahead_q_shared = queue_pick(q_shared, ahead_queue_sel);
  assign ahead_q_leave = (ahead_reverse_q ? leave_t'(reverse_cells) : '0) +
      ((pop_valid && pop_queue == ahead_queue) ? leave_t'(pop_cells) : '0);
  assign ahead_q_add_resv = ahead_charge_q ? charge_resv : '0;
  assign ahead_q_add_shared = ahead_charge_q ? charge_over : '0;

  assign ahead_g_shared = group_pick(g_shared, ahead_group_sel);
  assign ahead_g_headroom = group_pick(g_headroom, ahead_group_sel);
  assign ahead_g_leave = (ahead_reverse_g ? leave_t'(reverse_over) : '0) + leave_t'(ahead_lanes);
  assign ahead_g_add_shared = (ahead_charge_g && !charge_headroom) ? charge_over : '0;
  assign ahead_g_add_headroom = (ahead_charge_g && charge_headroom) ? charge_over : '0;

  assign hold_q_resv = queue_pick(q_resv, hold_queue_sel);
  assign hold_q_shared = queue_pick(q_shared, hold_queue_sel);
  assign hold_q_leave = (pop_valid && pop_queue == hold_queue) ? leave_t'(pop_cells) : '0;

  assign hold_g_shared = group_pick(g_shared, hold_group_sel);
  assign hold_g_headroom = group_pick(g_headroom, hold_group_sel);
  assign hold_g_leave = leave_t'(hold_lanes);

  // Replica checks read the queue of the beat's class on each port through the class select
  function automatic occ_t class_pick(input occ_t counts[NUM_QUEUES], input port_t port,
                                      input logic [NUM_CLASSES-1:0] sel);
    class_pick = '0;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      class_pick = class_pick | (counts[{port, CLASS_W'(c)}] & {OCC_W{sel[c]}});
    end
  endfunction

  function automatic logic class_hit(input logic [CLASS_W-1:0] class_of,
                                     input logic [NUM_CLASSES-1:0] sel);
    return sel[class_of];
  endfunction

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      logic pop_ahead;
      logic pop_hold;
      pop_ahead = pop_valid && port_of_queue(pop_queue) == port_t'(p) &&
          class_hit(pop_queue[CLASS_W-1:0], ahead_class_sel);
      pop_hold = pop_valid && port_of_queue(pop_queue) == port_t'(p) &&
          class_hit(pop_queue[CLASS_W-1:0], hold_class_sel);
      ahead_mc_shared[p] = class_pick(q_shared, port_t'(p), ahead_class_sel);
      ahead_mc_leave[p] =
          ((reverse_valid && reverse_ports[p] && class_hit(reverse_class, ahead_class_sel)) ?
           leave_t'(reverse_cells) : '0) + (pop_ahead ? leave_t'(pop_cells) : '0);
      ahead_mc_add_shared[p] = (charge_valid && charge_ports[p] &&
                                class_hit(charge_class, ahead_class_sel)) ? charge_over : '0;
      hold_mc_shared[p] = class_pick(q_shared, port_t'(p), hold_class_sel);
      hold_mc_leave[p] = pop_hold ? leave_t'(pop_cells) : '0;
      ramp_counts[p] = class_pick(q_resv, port_t'(p), ramp_class_sel) +
          class_pick(q_shared, port_t'(p), ramp_class_sel);
    end
  end

  // Shared pool use. A queue gives up min(shared, leaving) shared cells, and a group gives
  // up what its leaving untagged cells take beyond its headroom. Departures of one cycle
  // touch at most two queues (reversal and pop) and three groups (reversal and two lanes).
  function automatic leave_t shared_taken(input occ_t shared, input leave_t leaving);
    return (shared < occ_t'(leaving)) ? leave_t'(shared) : leaving;
  endfunction

  function automatic leave_t beyond_headroom(input occ_t headroom, input leave_t leaving);
    return (occ_t'(leaving) > headroom) ? leave_t'(occ_t'(leaving) - headroom) : '0;
  endfunction

  // A reversal touches every queue of its packet, and a pop to one of them leaves
  // together with the reversal there. Index 1 is with the reversal, index 0 without.
  pool_leave_t queue_leave[2];
  leave_t      group_leave[2];

  always_comb begin
    for (int unsigned with_reverse = 0; with_reverse < 2; with_reverse++) begin
      logic rev_on;
      logic pop_in_reverse;
      rev_on = with_reverse != 0 && reverse_valid;
      pop_in_reverse = rev_on && names_queue(reverse_ports, reverse_class, pop_queue);
      queue_leave[with_reverse] = '0;
      if (pop_valid && !pop_in_reverse) begin
        queue_leave[with_reverse] =
            pool_leave_t'(shared_taken(queue_pick(q_shared, pop_onehot), leave_t'(pop_cells)));
      end
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        queue_t rev_queue;
        leave_t leaving;
        rev_queue = {port_t'(p), reverse_class};
        leaving = leave_t'(reverse_cells) +
            ((pop_valid && pop_queue == rev_queue) ? leave_t'(pop_cells) : '0);
        if (rev_on && reverse_ports[p]) begin
          queue_leave[with_reverse] = queue_leave[with_reverse] +
              pool_leave_t'(shared_taken(class_pick(q_shared, port_t'(p), reverse_class_sel),
                                         leaving));
        end
      end
    end
  end

  always_comb begin
    for (int unsigned with_reverse = 0; with_reverse < 2; with_reverse++) begin
      logic   rev_on;
      logic   lane_on     [REL_PORTS];
      logic   lane_to_rev [REL_PORTS];
      logic   lane1_to_0;
      leave_t rev_cells;
      leave_t lane0_cells;
      leave_t lane1_cells;
      rev_on = with_reverse != 0 && reverse_valid;
      for (int unsigned l = 0; l < REL_PORTS; l++) begin
        lane_on[l] = lane_valid[l] && !lane_resv[l];
        lane_to_rev[l] = lane_on[l] && rev_on && lane_group[l] == reverse_group;
      end
      lane1_to_0 = lane_on[1] && lane_on[0] && !lane_to_rev[0] && lane_group[1] == lane_group[0];
      rev_cells = (rev_on ? leave_t'(reverse_over) : '0) + leave_t'(lane_to_rev[0]) +
          leave_t'(lane_to_rev[1]);
      lane0_cells = leave_t'(lane_on[0] && !lane_to_rev[0]) + leave_t'(lane1_to_0);
      lane1_cells = leave_t'(lane_on[1] && !lane_to_rev[1] && !lane1_to_0);
      group_leave[with_reverse] = (rev_on ? beyond_headroom(g_headroom[reverse_group], rev_cells) :
                                   '0) +
          (lane_on[0] ? beyond_headroom(g_headroom[lane_group[0]], lane0_cells) : '0) +
          (lane_on[1] ? beyond_headroom(g_headroom[lane_group[1]], lane1_cells) : '0);
    end
  end

  assign ahead_e_add   = charge_valid ? charge_egress : '0;
  assign ahead_i_add   = (charge_valid && !charge_headroom) ? charge_over : '0;
  assign ahead_e_leave = queue_leave[1];
  assign ahead_i_leave = group_leave[1];
  assign hold_e_leave  = queue_leave[0];
  assign hold_i_leave  = group_leave[0];

  use_t egress_total;
  use_t egress_next;

  assign egress_next = commit ? egress_total + use_t'(ahead_e_add) - use_t'(ahead_e_leave) :
      egress_total - use_t'(hold_e_leave);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      egress_total <= '0;
      egress_use   <= '0;
      ingress_use  <= '0;
    end else begin
      egress_total <= egress_next;
      egress_use   <= (egress_next > use_t'({OCC_W{1'b1}})) ? '1 : occ_t'(egress_next);
      if (commit) begin
        ingress_use <= ingress_use + occ_t'(ahead_i_add) - occ_t'(ahead_i_leave);
      end else begin
        ingress_use <= ingress_use - occ_t'(hold_i_leave);
      end
    end
  end

  // PFC scan reads
  assign scan_shared = g_shared[scan_group];
  assign scan_headroom = g_headroom[scan_group];

  // Statistics
  always_ff @(posedge clk) begin
    stat_q_resv <= q_resv[stat_queue];
    stat_q_shared <= q_shared[stat_queue];
    stat_g_resv <= g_resv[stat_group];
    stat_g_shared <= g_shared[stat_group];
    stat_g_headroom <= g_headroom[stat_group];
  end

  // A watermark holds the count of its own cycle already
  always_ff @(posedge clk) begin
    stat_q_watermark <= q_mark[stat_queue];
    stat_g_watermark <= g_mark[stat_group];
  end

endmodule
