// Occupancy counters of admission, per queue and per priority group, all in flops.
// Each entry applies the charges and reversals of every lane, the pops of every half and
// the discharges every cycle: subtractions first (shared before reserved for a queue,
// headroom before shared for a group), then the charges. A charge or reversal names its
// class and a mask of ports, one queue for unicast and up to eight for multicast. Two read
// ports per lane give the counts that a beat will see in the decision stage with this
// cycle's departures, and the threshold checks add the decisions' charges to them.
module ltm_adm_counters
  import ltm_pkg::*;
  import ltm_adm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Decision stage, charges and reversals take effect on commit
    input logic                                     commit,
    input logic        [LANES-1:0]                  charge_valid,
    input logic        [LANES-1:0][  NUM_PORTS-1:0] charge_ports,
    input logic        [LANES-1:0][    CLASS_W-1:0] charge_class,
    input group_t      [LANES-1:0]                  charge_group,
    input cells_t      [LANES-1:0]                  charge_resv,
    input cells_t      [LANES-1:0]                  charge_over,
    input logic        [LANES-1:0]                  charge_headroom,
    input pool_cells_t [LANES-1:0]                  charge_egress,
    input logic        [LANES-1:0]                  reverse_valid,
    input logic        [LANES-1:0][  NUM_PORTS-1:0] reverse_ports,
    input logic        [LANES-1:0][    CLASS_W-1:0] reverse_class,
    input logic        [LANES-1:0][NUM_CLASSES-1:0] reverse_class_sel,
    input group_t      [LANES-1:0]                  reverse_group,
    input cells_t      [LANES-1:0]                  reverse_cells,
    input cells_t      [LANES-1:0]                  reverse_resv,
    input cells_t      [LANES-1:0]                  reverse_over,

    // Pops of every half and the discharge slots of the cell pool
    input logic   [   HALVES-1:0]            pop_in_valid,
    input queue_t [   HALVES-1:0]            pop_in_queue,
    input logic   [   HALVES-1:0][LEN_W-1:0] pop_in_len,
    input logic   [REL_PORTS-1:0]            discharge_valid,
    input tag_t                              discharge_tag  [REL_PORTS],

    // Counts of each lane's beat now with this cycle's departures, for the beat entering the
    // decision stage's register (ahead, with the reversals of the decision stage) and for
    // the beat held there (hold)
    input  queue_t [LANES-1:0]                  ahead_queue,
    input  group_t [LANES-1:0]                  ahead_group,
    input  logic   [LANES-1:0][ NUM_QUEUES-1:0] ahead_queue_sel,
    input  logic   [LANES-1:0][ NUM_GROUPS-1:0] ahead_group_sel,
    input  logic   [LANES-1:0][NUM_CLASSES-1:0] ahead_class_sel,
    output occ_t   [LANES-1:0]                  ahead_q_resv,
    output occ_t   [LANES-1:0]                  ahead_q_shared,
    output leave_t [LANES-1:0]                  ahead_q_leave,
    output occ_t   [LANES-1:0]                  ahead_g_shared,
    output occ_t   [LANES-1:0]                  ahead_g_headroom,
    output leave_t [LANES-1:0]                  ahead_g_leave,
    output occ_t   [LANES-1:0][  NUM_PORTS-1:0] ahead_mc_shared,
    output leave_t [LANES-1:0][  NUM_PORTS-1:0] ahead_mc_leave,
    input  queue_t [LANES-1:0]                  hold_queue,
    input  group_t [LANES-1:0]                  hold_group,
    input  logic   [LANES-1:0][ NUM_QUEUES-1:0] hold_queue_sel,
    input  logic   [LANES-1:0][ NUM_GROUPS-1:0] hold_group_sel,
    input  logic   [LANES-1:0][NUM_CLASSES-1:0] hold_class_sel,
    output occ_t   [LANES-1:0]                  hold_q_resv,
    output occ_t   [LANES-1:0]                  hold_q_shared,
    output leave_t [LANES-1:0]                  hold_q_leave,
    output occ_t   [LANES-1:0]                  hold_g_shared,
    output occ_t   [LANES-1:0]                  hold_g_headroom,
    output leave_t [LANES-1:0]                  hold_g_leave,
    output occ_t   [LANES-1:0][  NUM_PORTS-1:0] hold_mc_shared,
    output leave_t [LANES-1:0][  NUM_PORTS-1:0] hold_mc_leave,

    // Cell counts of the queue of each parsed beat's class on every port, for its ECN ramps
    input  logic [LANES-1:0][NUM_CLASSES-1:0] ramp_class_sel,
    output occ_t [LANES-1:0][  NUM_PORTS-1:0] ramp_counts,

    // Shared pool use, and the cells leaving the pools this cycle with and without the
    // reversals. The egress use counts every replica and can pass the cell count's range, so
    // the checks get a copy saturated at its top, which decides the same while the pool fits
    // in the range.
    output occ_t        egress_use,
    output occ_t        ingress_use,
    output pool_cells_t ahead_e_leave,
    output leave_t      ahead_i_leave,
    output pool_cells_t hold_e_leave,
    output leave_t      hold_i_leave,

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

  localparam int unsigned DIFF_W = OCC_W + 1;
  localparam int unsigned SLOTS_W = $clog2(REL_PORTS + 1);
  // Reversals, then discharge slots, as sources of cells leaving the groups
  localparam int unsigned SOURCES = LANES + REL_PORTS;

  typedef logic [SLOTS_W-1:0] slots_t;

  typedef struct packed {
    occ_t resv;
    occ_t shared;
  } queue_occ_t;

  typedef struct packed {
    occ_t shared;
    occ_t headroom;
  } pool_occ_t;

  occ_t                   q_resv     [NUM_QUEUES];
  occ_t                   q_shared   [NUM_QUEUES];
  occ_t                   g_resv     [NUM_GROUPS];
  occ_t                   g_shared   [NUM_GROUPS];
  occ_t                   g_headroom [NUM_GROUPS];

  // Departures, registered
  logic   [   HALVES-1:0] pop_valid;
  queue_t [   HALVES-1:0] pop_queue;
  cells_t [   HALVES-1:0] pop_cells;
  logic   [REL_PORTS-1:0] lane_valid;
  group_t [REL_PORTS-1:0] lane_group;
  logic   [REL_PORTS-1:0] lane_resv;

  logic   [    LANES-1:0] charge_on;
  logic   [    LANES-1:0] reverse_on;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop_valid  <= '0;
      lane_valid <= '0;
    end else begin
      pop_valid  <= pop_in_valid;
      lane_valid <= discharge_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned h = 0; h < HALVES; h++) begin
      pop_queue[h] <= pop_in_queue[h];
      pop_cells[h] <= cells_of_len(pop_in_len[h]);
    end
    for (int unsigned l = 0; l < REL_PORTS; l++) begin
      lane_group[l] <= {discharge_tag[l].src_port, discharge_tag[l].pri};
      lane_resv[l]  <= discharge_tag[l].resv;
    end
  end

  // The same departures one-hot by entry, so no decode sits in front of the counter sums
  logic [NUM_QUEUES-1:0] pop_onehot[HALVES];
  logic [NUM_GROUPS-1:0] lane_onehot[REL_PORTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop_onehot  <= '{default: '0};
      lane_onehot <= '{default: '0};
    end else begin
      for (int unsigned h = 0; h < HALVES; h++) begin
        pop_onehot[h] <= '0;
        if (pop_in_valid[h]) begin
          pop_onehot[h][pop_in_queue[h]] <= 1'b1;
        end
      end
      for (int unsigned l = 0; l < REL_PORTS; l++) begin
        lane_onehot[l] <= '0;
        if (discharge_valid[l]) begin
          lane_onehot[l][{discharge_tag[l].src_port, discharge_tag[l].pri}] <= 1'b1;
        end
      end
    end
  end

  assign charge_on  = commit ? charge_valid : '0;
  assign reverse_on = commit ? reverse_valid : '0;

  // Queues that the charges and the reversals of this cycle touch
  function automatic logic [NUM_QUEUES-1:0] queues_of(input logic [NUM_PORTS-1:0] ports,
                                                      input logic [CLASS_W-1:0] class_of);
    queues_of = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      queues_of[{port_t'(p), class_of}] = ports[p];
    end
  endfunction

  logic [NUM_QUEUES-1:0] charge_queues [LANES];
  logic [NUM_QUEUES-1:0] reverse_queues[LANES];

  always_comb begin
    for (int unsigned k = 0; k < LANES; k++) begin
      charge_queues[k]  = queues_of(charge_ports[k], charge_class[k]);
      reverse_queues[k] = queues_of(reverse_ports[k], reverse_class[k]);
    end
  end

  // Queue view: reversals and pops leave shared first, then the charges land
  function automatic queue_occ_t queue_apply(input queue_occ_t now, input leave_t leaving,
                                             input leave_t add_resv, input leave_t add_shared);
    logic borrow;
    occ_t rest;
    {borrow, rest} = {1'b0, now.shared} - DIFF_W'(leaving);
    queue_apply.shared = (borrow ? '0 : rest) + OCC_W'(add_shared);
    queue_apply.resv = now.resv + (borrow ? rest : '0) + OCC_W'(add_resv);
  endfunction

  // Group view: untagged cells leave headroom first, then shared
  function automatic pool_occ_t pool_apply(input pool_occ_t now, input leave_t leaving,
                                           input leave_t add_shared, input leave_t add_headroom);
    logic borrow;
    occ_t rest;
    {borrow, rest} = {1'b0, now.headroom} - DIFF_W'(leaving);
    pool_apply.headroom = (borrow ? '0 : rest) + OCC_W'(add_headroom);
    pool_apply.shared = now.shared + (borrow ? rest : '0) + OCC_W'(add_shared);
  endfunction

  // Counter update. The watermarks take the new counts here, so the counter outputs, which
  // feed the threshold checks, carry no extra load for them.
  occ_t q_mark[NUM_QUEUES];
  occ_t g_mark[NUM_GROUPS];
  occ_t q_mark_now[NUM_QUEUES];
  occ_t g_mark_now[NUM_GROUPS];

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
        leave_t leaving;
        leave_t add_resv;
        leave_t add_shared;
        leaving = '0;
        add_resv = '0;
        add_shared = '0;
        for (int unsigned k = 0; k < LANES; k++) begin
          if (reverse_on[k] && reverse_queues[k][q]) leaving = leaving + leave_t'(reverse_cells[k]);
          if (charge_on[k] && charge_queues[k][q]) begin
            add_resv   = add_resv + leave_t'(charge_resv[k]);
            add_shared = add_shared + leave_t'(charge_over[k]);
          end
        end
        for (int unsigned h = 0; h < HALVES; h++) begin
          if (pop_onehot[h][q]) leaving = leaving + leave_t'(pop_cells[h]);
        end
        next = queue_apply('{resv: q_resv[q], shared: q_shared[q]}, leaving, add_resv, add_shared);
        q_resv[q]   <= next.resv;
        q_shared[q] <= next.shared;
        if (LANES == 1) begin
          if ((stat_q_mark_clear && stat_queue == queue_t'(q)) ||
              next.resv + next.shared > q_mark[q]) begin
            q_mark[q] <= next.resv + next.shared;
          end
        end else begin
          q_mark[q] <= q_mark_now[q];
        end
      end
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        pool_occ_t next;
        occ_t resv_next;
        leave_t over_out;
        leave_t resv_out;
        leave_t add_resv;
        leave_t add_shared;
        leave_t add_headroom;
        over_out = '0;
        resv_out = '0;
        add_resv = '0;
        add_shared = '0;
        add_headroom = '0;
        for (int unsigned k = 0; k < LANES; k++) begin
          if (reverse_on[k] && reverse_group[k] == group_t'(g)) begin
            over_out = over_out + leave_t'(reverse_over[k]);
            resv_out = resv_out + leave_t'(reverse_resv[k]);
          end
          if (charge_on[k] && charge_group[k] == group_t'(g)) begin
            add_resv = add_resv + leave_t'(charge_resv[k]);
            if (charge_headroom[k]) add_headroom = add_headroom + leave_t'(charge_over[k]);
            else add_shared = add_shared + leave_t'(charge_over[k]);
          end
        end
        for (int unsigned l = 0; l < REL_PORTS; l++) begin
          if (lane_onehot[l][g]) begin
            if (lane_resv[l]) resv_out = resv_out + 1'b1;
            else over_out = over_out + 1'b1;
          end
        end
        next = pool_apply('{shared: g_shared[g], headroom: g_headroom[g]}, over_out, add_shared,
                          add_headroom);
        resv_next = g_resv[g] - OCC_W'(resv_out) + OCC_W'(add_resv);
        g_resv[g]     <= resv_next;
        g_shared[g]   <= next.shared;
        g_headroom[g] <= next.headroom;
        if (LANES == 1) begin
          if ((stat_g_mark_clear && stat_group == group_t'(g)) ||
              resv_next + next.shared + next.headroom > g_mark[g]) begin
            g_mark[g] <= resv_next + next.shared + next.headroom;
          end
        end else begin
          g_mark[g] <= g_mark_now[g];
        end
      end
    end
  end

  // Read terms. The ahead port takes the reversals of the decision stage without waiting
  // for commit, which keeps commit off this path, and is used only when that stage commits
  // or is empty. The leaving cells are summed beside the counter read.

  // Port bit and class compare rather than a lookup in the decoded queues, which keeps the
  // decode off the threshold path
  function automatic logic names_queue(input logic [NUM_PORTS-1:0] ports,
                                       input logic [CLASS_W-1:0] class_of, input queue_t target);
    return ports[port_of_queue(target)] && class_of == target[CLASS_W-1:0];
  endfunction

  // Untagged discharges of one group
  function automatic slots_t untagged(input group_t group);
    untagged = '0;
    for (int unsigned l = 0; l < REL_PORTS; l++) begin
      untagged = untagged + slots_t'(lane_valid[l] && !lane_resv[l] && lane_group[l] == group);
    end
  endfunction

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

  // Replica checks read the queue of the beat's class on each port through the class select
  function automatic occ_t class_pick(input occ_t counts[NUM_QUEUES], input port_t at_port,
                                      input logic [NUM_CLASSES-1:0] sel);
    class_pick = '0;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      class_pick = class_pick | (counts[{at_port, CLASS_W'(c)}] & {OCC_W{sel[c]}});
    end
  endfunction

  function automatic logic class_hit(input logic [CLASS_W-1:0] class_of,
                                     input logic [NUM_CLASSES-1:0] sel);
    return sel[class_of];
  endfunction

  // Cells popped from one queue, and from the queue of a class on one port
  function automatic leave_t popped(input queue_t target);
    popped = '0;
    for (int unsigned h = 0; h < HALVES; h++) begin
      if (pop_valid[h] && pop_queue[h] == target) popped = popped + leave_t'(pop_cells[h]);
    end
  endfunction

  function automatic leave_t popped_class(input port_t at_port, input logic [NUM_CLASSES-1:0] sel);
    popped_class = '0;
    for (int unsigned h = 0; h < HALVES; h++) begin
      if (pop_valid[h] && port_of_queue(
              pop_queue[h]
          ) == at_port && class_hit(
              pop_queue[h][CLASS_W-1:0], sel
          )) begin
        popped_class = popped_class + leave_t'(pop_cells[h]);
      end
    end
  endfunction

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      leave_t reversed_q;
      leave_t reversed_g;
      reversed_q = '0;
      reversed_g = '0;
      for (int unsigned k = 0; k < LANES; k++) begin
        if (reverse_valid[k] && names_queue(
                reverse_ports[k], reverse_class[k], ahead_queue[l]
            )) begin
          reversed_q = reversed_q + leave_t'(reverse_cells[k]);
        end
        if (reverse_valid[k] && reverse_group[k] == ahead_group[l]) begin
          reversed_g = reversed_g + leave_t'(reverse_over[k]);
        end
      end

      ahead_q_resv[l] = queue_pick(q_resv, ahead_queue_sel[l]);
      ahead_q_shared[l] = queue_pick(q_shared, ahead_queue_sel[l]);
      ahead_q_leave[l] = reversed_q + popped(ahead_queue[l]);
      ahead_g_shared[l] = group_pick(g_shared, ahead_group_sel[l]);
      ahead_g_headroom[l] = group_pick(g_headroom, ahead_group_sel[l]);
      ahead_g_leave[l] = reversed_g + leave_t'(untagged(ahead_group[l]));

      hold_q_resv[l] = queue_pick(q_resv, hold_queue_sel[l]);
      hold_q_shared[l] = queue_pick(q_shared, hold_queue_sel[l]);
      hold_q_leave[l] = popped(hold_queue[l]);
      hold_g_shared[l] = group_pick(g_shared, hold_group_sel[l]);
      hold_g_headroom[l] = group_pick(g_headroom, hold_group_sel[l]);
      hold_g_leave[l] = leave_t'(untagged(hold_group[l]));

      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        leave_t reversed_p;
        reversed_p = '0;
        for (int unsigned k = 0; k < LANES; k++) begin
          if (reverse_valid[k] && reverse_ports[k][p] && class_hit(
                  reverse_class[k], ahead_class_sel[l]
              )) begin
            reversed_p = reversed_p + leave_t'(reverse_cells[k]);
          end
        end
        ahead_mc_shared[l][p] = class_pick(q_shared, port_t'(p), ahead_class_sel[l]);
        ahead_mc_leave[l][p] = reversed_p + popped_class(port_t'(p), ahead_class_sel[l]);
        hold_mc_shared[l][p] = class_pick(q_shared, port_t'(p), hold_class_sel[l]);
        hold_mc_leave[l][p] = popped_class(port_t'(p), hold_class_sel[l]);
        ramp_counts[l][p] = class_pick(q_resv, port_t'(p), ramp_class_sel[l]) +
            class_pick(q_shared, port_t'(p), ramp_class_sel[l]);
      end
    end
  end

  // Shared pool use. A queue gives up min(shared, leaving) shared cells, and a group gives
  // up what its leaving untagged cells take beyond its headroom. Departures of one cycle
  // touch the pops' queues and the reversals' queues, and the groups of the reversals and
  // the discharge slots.
  function automatic leave_t shared_taken(input occ_t shared, input leave_t leaving);
    return (shared < occ_t'(leaving)) ? leave_t'(shared) : leaving;
  endfunction

  function automatic leave_t beyond_headroom(input occ_t headroom, input leave_t leaving);
    return (occ_t'(leaving) > headroom) ? leave_t'(occ_t'(leaving) - headroom) : '0;
  endfunction

  // A reversal touches every queue of its packet, and a pop or a later lane's reversal to one
  // of them leaves together with the first reversal there. Index 1 is with the reversals,
  // index 0 without.
  localparam int unsigned TERMS = HALVES + LANES * NUM_PORTS;

  pool_cells_t queue_leave[2];
  leave_t      group_leave[2];
  leave_t      leave_term [2] [TERMS];

  always_comb begin
    for (int unsigned with_reverse = 0; with_reverse < 2; with_reverse++) begin
      logic [LANES-1:0] rev_on;
      rev_on = (with_reverse != 0) ? reverse_valid : '0;
      for (int unsigned h = 0; h < HALVES; h++) begin
        logic pop_in_reverse;
        pop_in_reverse = 1'b0;
        for (int unsigned k = 0; k < LANES; k++) begin
          if (rev_on[k] && names_queue(reverse_ports[k], reverse_class[k], pop_queue[h])) begin
            pop_in_reverse = 1'b1;
          end
        end
        leave_term[with_reverse][h] = (pop_valid[h] && !pop_in_reverse) ?
            shared_taken(queue_pick(q_shared, pop_onehot[h]), leave_t'(pop_cells[h])) : '0;
      end
      for (int unsigned k = 0; k < LANES; k++) begin
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          queue_t rev_queue;
          leave_t leaving;
          logic   earlier;
          rev_queue = {port_t'(p), reverse_class[k]};
          leaving   = leave_t'(reverse_cells[k]) + popped(rev_queue);
          earlier   = 1'b0;
          for (int unsigned j = 0; j < LANES; j++) begin
            if (rev_on[j] && names_queue(reverse_ports[j], reverse_class[j], rev_queue)) begin
              if (j < k) earlier = 1'b1;
              if (j > k) leaving = leaving + leave_t'(reverse_cells[j]);
            end
          end
          leave_term[with_reverse][HALVES+k*NUM_PORTS+p] =
              (rev_on[k] && reverse_ports[k][p] && !earlier) ?
              shared_taken(class_pick(q_shared, port_t'(p), reverse_class_sel[k]), leaving) : '0;
        end
      end
      queue_leave[with_reverse] = '0;
      for (int unsigned i = 0; i < TERMS; i++) begin
        queue_leave[with_reverse] = queue_leave[with_reverse] +
            pool_cells_t'(leave_term[with_reverse][i]);
      end
    end
  end

  // Group sources: reversals first, then the discharge slots. The first source of a group
  // takes every source's cells of that group.
  always_comb begin
    for (int unsigned with_reverse = 0; with_reverse < 2; with_reverse++) begin
      logic   source_on   [SOURCES];
      group_t source_group[SOURCES];
      leave_t source_cells[SOURCES];
      for (int unsigned k = 0; k < LANES; k++) begin
        source_on[k] = with_reverse != 0 && reverse_valid[k];
        source_group[k] = reverse_group[k];
        source_cells[k] = leave_t'(reverse_over[k]);
      end
      for (int unsigned l = 0; l < REL_PORTS; l++) begin
        source_on[LANES+l] = lane_valid[l] && !lane_resv[l];
        source_group[LANES+l] = lane_group[l];
        source_cells[LANES+l] = leave_t'(1'b1);
      end
      group_leave[with_reverse] = '0;
      for (int unsigned s = 0; s < SOURCES; s++) begin
        logic   first;
        leave_t cells;
        first = source_on[s];
        cells = source_cells[s];
        for (int unsigned j = 0; j < SOURCES; j++) begin
          if (source_on[j] && source_group[j] == source_group[s]) begin
            if (j < s) first = 1'b0;
            if (j > s) cells = cells + source_cells[j];
          end
        end
        if (first) begin
          group_leave[with_reverse] = group_leave[with_reverse] +
              beyond_headroom(g_headroom[source_group[s]], cells);
        end
      end
    end
  end

  pool_cells_t charged_egress;
  leave_t      charged_ingress;

  always_comb begin
    charged_egress  = '0;
    charged_ingress = '0;
    for (int unsigned k = 0; k < LANES; k++) begin
      if (charge_valid[k]) charged_egress = charged_egress + charge_egress[k];
      if (charge_valid[k] && !charge_headroom[k])
        charged_ingress = charged_ingress + leave_t'(charge_over[k]);
    end
  end

  assign ahead_e_leave = queue_leave[1];
  assign ahead_i_leave = group_leave[1];
  assign hold_e_leave  = queue_leave[0];
  assign hold_i_leave  = group_leave[0];

  use_t egress_total;
  use_t egress_next;

  // In the two-lane build the egress pool's departures come off one cycle late: each queue's
  // share is registered and summed in the next cycle, because the sum over two pops and two
  // reversals does not fit behind the counter reads. The checks then see the use before the
  // departures of this cycle and the one before.
  pool_cells_t egress_pending;
  pool_cells_t egress_out_ahead;
  pool_cells_t egress_out_hold;

  if (LANES > 1) begin : g_late_leave
    leave_t pending_term[TERMS];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pending_term <= '{default: '0};
      end else begin
        pending_term <= commit ? leave_term[1] : leave_term[0];
      end
    end

    always_comb begin
      egress_pending = '0;
      for (int unsigned i = 0; i < TERMS; i++) begin
        egress_pending = egress_pending + pool_cells_t'(pending_term[i]);
      end
    end

    assign egress_out_ahead = egress_pending;
    assign egress_out_hold  = egress_pending;
  end else begin : g_leave
    assign egress_pending   = '0;
    assign egress_out_ahead = ahead_e_leave;
    assign egress_out_hold  = hold_e_leave;
  end

  assign egress_next = commit ? egress_total + use_t'(charged_egress) - use_t'(egress_out_ahead) :
      egress_total - use_t'(egress_out_hold);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      egress_total <= '0;
      egress_use   <= '0;
      ingress_use  <= '0;
    end else begin
      egress_total <= egress_next;
      egress_use   <= (egress_next > use_t'({OCC_W{1'b1}})) ? '1 : occ_t'(egress_next);
      if (commit) begin
        ingress_use <= ingress_use + occ_t'(charged_ingress) - occ_t'(ahead_i_leave);
      end else begin
        ingress_use <= ingress_use - occ_t'(hold_i_leave);
      end
    end
  end

  // PFC scan reads
  assign scan_shared   = g_shared[scan_group];
  assign scan_headroom = g_headroom[scan_group];

  // Statistics
  always_ff @(posedge clk) begin
    stat_q_resv <= q_resv[stat_queue];
    stat_q_shared <= q_shared[stat_queue];
    stat_g_resv <= g_resv[stat_group];
    stat_g_shared <= g_shared[stat_group];
    stat_g_headroom <= g_headroom[stat_group];
  end

  // Watermarks as of this cycle. In the two-lane build the counts after both lanes' charges
  // come too late in the cycle for a compare, so the register compares the counter a cycle
  // later, with the clear strobe delayed alike, and the read takes the larger of the two.
  // That gives the one-lane value in every cycle.
  if (LANES > 1) begin : g_late_mark
    logic   q_clear;
    logic   g_clear;
    queue_t q_clear_queue;
    group_t g_clear_group;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        q_clear <= 1'b0;
        g_clear <= 1'b0;
      end else begin
        q_clear <= stat_q_mark_clear;
        g_clear <= stat_g_mark_clear;
      end
    end

    always_ff @(posedge clk) begin
      q_clear_queue <= stat_queue;
      g_clear_group <= group_t'(stat_group);
    end

    always_comb begin
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        occ_t count;
        count = q_resv[q] + q_shared[q];
        q_mark_now[q] = ((q_clear && q_clear_queue == queue_t'(q)) || count > q_mark[q]) ?
            count : q_mark[q];
      end
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        occ_t count;
        count = g_resv[g] + g_shared[g] + g_headroom[g];
        g_mark_now[g] = ((g_clear && g_clear_group == group_t'(g)) || count > g_mark[g]) ?
            count : g_mark[g];
      end
    end
  end else begin : g_prompt_mark
    assign q_mark_now = q_mark;
    assign g_mark_now = g_mark;
  end

  always_ff @(posedge clk) begin
    stat_q_watermark <= q_mark_now[stat_queue];
    stat_g_watermark <= g_mark_now[stat_group];
  end

endmodule
