// Occupancy counters of admission, per queue and per priority group, all in flops.
// Each entry applies its own charge, reversal, pop and discharges every cycle: subtractions
// first (shared before reserved for a queue, headroom before shared for a group), then the
// charge. Two read ports give the terms of the counts that a beat will see in the decision
// stage, and the threshold check adds them up together with its own sums.
module ltm_adm_counters
  import ltm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Decision stage, charge and reversal take effect on commit
    input logic                     commit,
    input logic                     charge_valid,
    input queue_t                   charge_queue,
    input logic   [    GROUP_W-1:0] charge_group,
    input logic   [PKT_CELLS_W-1:0] charge_resv,
    input logic   [PKT_CELLS_W-1:0] charge_over,
    input logic                     charge_headroom,
    input logic                     reverse_valid,
    input queue_t                   reverse_queue,
    input logic   [    GROUP_W-1:0] reverse_group,
    input logic   [PKT_CELLS_W-1:0] reverse_cells,
    input logic   [PKT_CELLS_W-1:0] reverse_resv,
    input logic   [PKT_CELLS_W-1:0] reverse_over,

    // Departures
    ltm_queue_if.adm     queue,
    ltm_discharge_if.adm discharge,

    // Terms of the counts after this cycle with the decision stage committing: the counts
    // now, the cells leaving this cycle and the charge landing
    input  queue_t                   ahead_queue,
    input  logic   [    GROUP_W-1:0] ahead_group,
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

    // The same with the decision stage held, when only departures land
    input  queue_t                 hold_queue,
    input  logic   [  GROUP_W-1:0] hold_group,
    output occ_t                   hold_q_resv,
    output occ_t                   hold_q_shared,
    output logic   [PKT_CELLS_W:0] hold_q_leave,
    output occ_t                   hold_g_shared,
    output occ_t                   hold_g_headroom,
    output logic   [PKT_CELLS_W:0] hold_g_leave,

    // Statistics, one cycle after the select
    input  queue_t               stat_queue,
    input  logic   [GROUP_W-1:0] stat_group,
    output occ_t                 stat_q_resv,
    output occ_t                 stat_q_shared,
    output occ_t                 stat_g_resv,
    output occ_t                 stat_g_shared,
    output occ_t                 stat_g_headroom
);

  localparam int unsigned LANES = 2;
  localparam int unsigned DIFF_W = OCC_W + 1;

  typedef logic [PKT_CELLS_W-1:0] cells_t;
  typedef logic [PKT_CELLS_W:0] leave_t;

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
  logic   lane_valid [     LANES];
  group_t lane_group [     LANES];
  logic   lane_resv  [     LANES];

  logic   charge_on;
  logic   reverse_on;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop_valid  <= 1'b0;
      lane_valid <= '{default: 1'b0};
    end else begin
      pop_valid <= queue.done_valid;
      for (int unsigned l = 0; l < LANES; l++) begin
        lane_valid[l] <= discharge.valid[l];
      end
    end
  end

  always_ff @(posedge clk) begin
    pop_queue <= queue.done_queue;
    pop_cells <= cells_of_len(queue.done_desc.len);
    for (int unsigned l = 0; l < LANES; l++) begin
      lane_group[l] <= {discharge.tag[l].src_port, discharge.tag[l].pri};
      lane_resv[l]  <= discharge.tag[l].resv;
    end
  end

  // The same departures one-hot by entry, so no decode sits in front of the counter sums
  logic [NUM_QUEUES-1:0] pop_onehot;
  logic [NUM_GROUPS-1:0] lane_onehot[LANES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop_onehot  <= '0;
      lane_onehot <= '{default: '0};
    end else begin
      pop_onehot <= '0;
      if (queue.done_valid) begin
        pop_onehot[queue.done_queue] <= 1'b1;
      end
      for (int unsigned l = 0; l < LANES; l++) begin
        lane_onehot[l] <= '0;
        if (discharge.valid[l]) begin
          lane_onehot[l][{discharge.tag[l].src_port, discharge.tag[l].pri}] <= 1'b1;
        end
      end
    end
  end

  assign charge_on  = commit && charge_valid;
  assign reverse_on = commit && reverse_valid;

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

  // Counter update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q_resv <= '{default: '0};
      q_shared <= '{default: '0};
      g_resv <= '{default: '0};
      g_shared <= '{default: '0};
      g_headroom <= '{default: '0};
    end else begin
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        queue_occ_t next;
        next = queue_apply(
          '{resv: q_resv[q], shared: q_shared[q]},
          reverse_on && reverse_queue == queue_t'(q),
          pop_onehot[q],
          charge_on && charge_queue == queue_t'(q)
        );
        q_resv[q]   <= next.resv;
        q_shared[q] <= next.shared;
      end
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        logic reverse_hit;
        logic charge_hit;
        logic lane0_hit;
        logic lane1_hit;
        pool_occ_t next;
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
        g_resv[g]     <= resv_apply(g_resv[g], reverse_hit, charge_hit, lane0_hit, lane1_hit);
        g_shared[g]   <= next.shared;
        g_headroom[g] <= next.headroom;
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

  assign ahead_reverse_q = reverse_valid && reverse_queue == ahead_queue;
  assign ahead_charge_q = charge_valid && charge_queue == ahead_queue;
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

  assign ahead_q_resv = q_resv[ahead_queue];
  assign ahead_q_shared = q_shared[ahead_queue];
  assign ahead_q_leave = (ahead_reverse_q ? leave_t'(reverse_cells) : '0) +
      ((pop_valid && pop_queue == ahead_queue) ? leave_t'(pop_cells) : '0);
  assign ahead_q_add_resv = ahead_charge_q ? charge_resv : '0;
  assign ahead_q_add_shared = ahead_charge_q ? charge_over : '0;

  assign ahead_g_shared = g_shared[ahead_group];
  assign ahead_g_headroom = g_headroom[ahead_group];
  assign ahead_g_leave = (ahead_reverse_g ? leave_t'(reverse_over) : '0) + leave_t'(ahead_lanes);
  assign ahead_g_add_shared = (ahead_charge_g && !charge_headroom) ? charge_over : '0;
  assign ahead_g_add_headroom = (ahead_charge_g && charge_headroom) ? charge_over : '0;

  assign hold_q_resv = q_resv[hold_queue];
  assign hold_q_shared = q_shared[hold_queue];
  assign hold_q_leave = (pop_valid && pop_queue == hold_queue) ? leave_t'(pop_cells) : '0;

  assign hold_g_shared = g_shared[hold_group];
  assign hold_g_headroom = g_headroom[hold_group];
  assign hold_g_leave = leave_t'(hold_lanes);

  // Statistics
  always_ff @(posedge clk) begin
    stat_q_resv <= q_resv[stat_queue];
    stat_q_shared <= q_shared[stat_queue];
    stat_g_resv <= g_resv[stat_group];
    stat_g_shared <= g_shared[stat_group];
    stat_g_headroom <= g_headroom[stat_group];
  end

endmodule
