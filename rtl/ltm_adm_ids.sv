// Replica ids of admission, per priority group in the shared id pool and in the group's id
// headroom. We work out the id rooms of a beat one cycle before its decision, from the
// counters plus the cancels and the charges that the decision stage makes in that cycle, so
// the decision only compares its replica count with two small registered rooms. In the
// one-lane build the charge is known late in the cycle, so it meets the rooms through a
// select over every size it can have. In the two-lane build a lane's rooms also leave out
// the largest id count of the lane before in the same cycle.
module ltm_adm_ids
  import ltm_pkg::*;
#(
    parameter int unsigned COUNT_W = $clog2(NUM_PORTS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Decision stage, the charges and the cancels take effect on commit
    input logic                            commit,
    input logic   [LANES-1:0]              charge_valid,
    input group_t [LANES-1:0]              charge_group,
    input logic   [LANES-1:0][COUNT_W-1:0] charge_ids,
    input logic   [LANES-1:0]              charge_id_headroom,
    input logic   [LANES-1:0]              reverse_valid,
    input group_t [LANES-1:0]              reverse_group,
    input logic   [LANES-1:0][COUNT_W-1:0] reverse_ids,

    // Popped replicas of every half
    input logic   [HALVES-1:0] pop_in_valid,
    input group_t [HALVES-1:0] pop_in_group,

    // Beats entering the decision stage, taken from the ahead side when they move on and
    // from the hold side while the decision stage keeps them, and the largest id count of the
    // lane before in the same cycle
    input logic                               load_ahead,
    input group_t [LANES-1:0]                 ahead_group,
    input logic   [LANES-1:0][NUM_GROUPS-1:0] ahead_group_sel,
    input ids_t   [LANES-1:0]                 ahead_limit,
    input ids_t   [LANES-1:0]                 ahead_headroom_size,
    input ids_t   [LANES-1:0]                 ahead_pool,
    input logic   [LANES-1:0][   COUNT_W-1:0] ahead_pair_ids,
    input logic   [LANES-1:0][NUM_GROUPS-1:0] hold_group_sel,
    input ids_t   [LANES-1:0]                 hold_limit,
    input ids_t   [LANES-1:0]                 hold_headroom_size,
    input ids_t   [LANES-1:0]                 hold_pool,
    input logic   [LANES-1:0][   COUNT_W-1:0] hold_pair_ids,

    // Rooms of the beats in the decision stage, saturated at NUM_PORTS
    output logic [LANES-1:0][COUNT_W-1:0] room,
    output logic [LANES-1:0][COUNT_W-1:0] headroom_room,

    // Counts of each decided beat's group after its charge, for the PFC arrival
    output ids_t [LANES-1:0] arr_ids,
    output ids_t [LANES-1:0] arr_id_room,
    output ids_t [LANES-1:0] arr_id_headroom,

    // PFC scan on the live set, answered in the same cycle
    input  group_t scan_group,
    input  ids_t   scan_limit,
    input  ids_t   live_pool,
    output ids_t   scan_ids,
    output ids_t   scan_id_room,
    output ids_t   scan_id_headroom,

    // Statistics, one cycle after the select
    input  group_t stat_group,
    output ids_t   stat_ids,
    output ids_t   stat_id_headroom,

    output ids_t ids_used
);

  localparam int unsigned GAP_W = IDS_W + 2;
  localparam int unsigned CLIP_W = COUNT_W + 1;
  localparam logic [CLIP_W-1:0] CLIP_MAX = CLIP_W'(2 * NUM_PORTS);
  // Every value of a charge count has a room entry, so no read passes the end
  localparam int unsigned SIZES = 2 ** COUNT_W;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [CLIP_W-1:0] clip_t;
  typedef logic signed [GAP_W-1:0] gap_t;
  typedef logic signed [CLIP_W+1:0] near_t;

  // Counts of one beat's group as its decision will see them. The gaps are limit minus use
  // before this beat's forwarded charge, and the forwarded parts are the charge of the
  // decision made while the beat moved into the decision stage.
  typedef struct packed {
    ids_t shared;
    ids_t headroom;
    gap_t limit_gap;
    gap_t pool_gap;
    count_t forward_shared;
    logic [COUNT_W:0] forward_pool;
    count_t forward_headroom;
    count_t room;
    count_t headroom_room;
  } view_t;

  ids_t shared_ids[NUM_GROUPS];
  ids_t headroom_ids[NUM_GROUPS];
  ids_t pool_used;

  logic [LANES-1:0] charge_on;
  logic [LANES-1:0] reverse_on;

  assign charge_on  = commit ? charge_valid : '0;
  assign reverse_on = commit ? reverse_valid : '0;

  // Registered pops, one id each
  logic   [HALVES-1:0]                 pop_valid;
  group_t [HALVES-1:0]                 pop_group;
  logic   [HALVES-1:0][NUM_GROUPS-1:0] pop_onehot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop_valid  <= '0;
      pop_onehot <= '0;
    end else begin
      pop_valid  <= pop_in_valid;
      pop_onehot <= '0;
      for (int unsigned h = 0; h < HALVES; h++) begin
        if (pop_in_valid[h]) begin
          pop_onehot[h][pop_in_group[h]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    pop_group <= pop_in_group;
  end

  // Ids leave headroom first, then shared, and the charge lands after them
  function automatic count_t take_from(input ids_t count, input count_t leaving);
    return (count < ids_t'(leaving)) ? count_t'(count) : leaving;
  endfunction

  // Room helpers. A gap is clipped to 0 to 2 x NUM_PORTS, which is all that a replica
  // count plus a forwarded charge can need.
  function automatic clip_t clip(input gap_t gap);
    if (gap < 0) return '0;
    if (gap > gap_t'(CLIP_MAX)) return CLIP_MAX;
    return clip_t'(gap);
  endfunction

  // Clip of a gap plus a late count of up to SIZES - 1. The count adds into the low bits of
  // the gap only, and the ends of the range are settled from the full gap beside that sum.
  function automatic clip_t clip_after(input gap_t gap, input count_t extra);
    near_t sum;
    if (gap > gap_t'(CLIP_MAX)) return CLIP_MAX;
    if (gap < -gap_t'(SIZES)) return '0;
    sum = near_t'(gap) + near_t'(extra);
    return clip(gap_t'(sum));
  endfunction

  function automatic count_t saturate(input clip_t value);
    return (value > clip_t'(NUM_PORTS)) ? count_t'(NUM_PORTS) : count_t'(value);
  endfunction

  function automatic clip_t less(input clip_t value, input count_t amount);
    return (value > clip_t'(amount)) ? value - clip_t'(amount) : '0;
  endfunction

  function automatic clip_t smaller(input clip_t a, input clip_t b);
    return (a < b) ? a : b;
  endfunction

  function automatic ids_t pick(input ids_t counts[NUM_GROUPS], input logic [NUM_GROUPS-1:0] sel);
    pick = '0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      pick = pick | (counts[g] & {IDS_W{sel[g]}});
    end
  endfunction

  if (LANES == 1) begin : g_one
  count_t headroom_leave[NUM_GROUPS];
  count_t shared_leave  [NUM_GROUPS];

  always_comb begin
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      count_t leaving;
      leaving = ((reverse_on && group_t'(reverse_group) == group_t'(g)) ? reverse_ids : '0) +
          count_t'(pop_onehot[0][g]);
      headroom_leave[g] = take_from(headroom_ids[g], leaving);
      shared_leave[g] = leaving - headroom_leave[g];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shared_ids   <= '{default: '0};
      headroom_ids <= '{default: '0};
    end else begin
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        logic charge_hit;
        charge_hit = charge_on && group_t'(charge_group) == group_t'(g);
        headroom_ids[g] <= headroom_ids[g] - ids_t'(headroom_leave[g]) +
            ((charge_hit && charge_id_headroom) ? ids_t'(charge_ids) : '0);
        shared_ids[g] <= shared_ids[g] - ids_t'(shared_leave[g]) +
            ((charge_hit && !charge_id_headroom) ? ids_t'(charge_ids) : '0);
      end
    end
  end

  // Pool use. At most two groups give ids back in one cycle, the cancel's and the pop's.
  count_t pool_leave_cancel;
  count_t pool_leave_pop;
  logic   pop_apart;

  assign pop_apart = !(reverse_on && reverse_group == pop_group);
  assign pool_leave_cancel = reverse_on ? shared_leave[reverse_group] : '0;
  assign pool_leave_pop = (pop_valid && pop_apart) ? shared_leave[pop_group] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pool_used <= '0;
    end else begin
      pool_used <= pool_used - ids_t'(pool_leave_cancel) - ids_t'(pool_leave_pop) +
          ((charge_on && !charge_id_headroom) ? ids_t'(charge_ids) : '0);
    end
  end



  // Cancel of this cycle as the next decision sees it. It is split on the headroom count
  // before this cycle's pop, which can only leave more ids counted as held. The split is
  // formed for every group while the record's group is decoded, and a select follows.
  count_t cancel_split[NUM_GROUPS];
  count_t cancel_ids;
  count_t cancel_headroom;
  count_t cancel_shared;
  logic cancel_same;

  always_comb begin
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      cancel_split[g] = take_from(headroom_ids[g], reverse_ids);
    end
  end

  assign cancel_ids = reverse_valid ? reverse_ids : '0;
  assign cancel_headroom = reverse_valid ? cancel_split[reverse_group] : '0;
  assign cancel_shared = cancel_ids - cancel_headroom;
  assign cancel_same = reverse_valid && reverse_group == ahead_group;

  // Ahead view. It leaves commit out because it is taken only when the decision stage
  // commits or is empty.
  ids_t   ahead_shared;
  ids_t   ahead_headroom;
  count_t ahead_cancel_shared;
  count_t ahead_cancel_headroom;
  gap_t   ahead_limit_gap;
  gap_t   ahead_pool_gap;
  logic   charge_same;
  count_t charge_shared;
  view_t  ahead_view;

  assign ahead_shared = pick(shared_ids, ahead_group_sel);
  assign ahead_headroom = pick(headroom_ids, ahead_group_sel);
  assign ahead_cancel_shared = cancel_same ? cancel_shared : '0;
  assign ahead_cancel_headroom = cancel_same ? cancel_headroom : '0;
  assign ahead_limit_gap = gap_t'(ahead_limit) - gap_t'(ahead_shared) + gap_t'(ahead_cancel_shared);
  assign ahead_pool_gap = gap_t'(ahead_pool) - gap_t'(pool_used) + gap_t'(cancel_shared);
  assign charge_same = charge_valid && charge_group == ahead_group;
  assign charge_shared = (charge_valid && !charge_id_headroom) ? charge_ids : '0;

  // Rooms after every size the charge of this cycle can have, for a charge to the beat's
  // own group and for one to another group, which takes only from the pool
  clip_t  limit_clip;
  clip_t  pool_clip;
  clip_t  headroom_clip;
  count_t room_same          [SIZES];
  count_t room_other         [SIZES];
  count_t headroom_room_after[SIZES];

  // The cancel comes late, so it meets each gap only in its clip
  assign limit_clip = clip_after(gap_t'(ahead_limit) - gap_t'(ahead_shared), ahead_cancel_shared);
  assign pool_clip = clip_after(
      gap_t'(ahead_pool) - gap_t'(pool_used) - gap_t'(ahead_pair_ids), cancel_shared
  );
  assign headroom_clip = clip_after(
      gap_t'(ahead_headroom_size) - gap_t'(ahead_headroom), ahead_cancel_headroom
  );

  always_comb begin
    for (int unsigned size = 0; size < SIZES; size++) begin
      room_same[size] = saturate(less(smaller(limit_clip, pool_clip), count_t'(size)));
      room_other[size] = saturate(smaller(limit_clip, less(pool_clip, count_t'(size))));
      headroom_room_after[size] = saturate(less(headroom_clip, count_t'(size)));
    end
  end

  always_comb begin
    ahead_view.shared = ahead_shared - ids_t'(ahead_cancel_shared);
    ahead_view.headroom = ahead_headroom - ids_t'(ahead_cancel_headroom);
    ahead_view.limit_gap = ahead_limit_gap;
    ahead_view.pool_gap = ahead_pool_gap;
    ahead_view.forward_shared = charge_same ? charge_shared : '0;
    ahead_view.forward_pool = (COUNT_W + 1)'(charge_shared);
    ahead_view.forward_headroom = (charge_same && charge_id_headroom) ? charge_ids : '0;
    ahead_view.room = charge_same ? room_same[charge_shared] : room_other[charge_shared];
    ahead_view.headroom_room = headroom_room_after[ahead_view.forward_headroom];
  end

  // Hold view, while the decision stage neither commits a charge nor a cancel
  ids_t  hold_shared;
  ids_t  hold_headroom;
  view_t hold_view;

  assign hold_shared   = pick(shared_ids, hold_group_sel);
  assign hold_headroom = pick(headroom_ids, hold_group_sel);

  always_comb begin
    hold_view.shared = hold_shared;
    hold_view.headroom = hold_headroom;
    hold_view.limit_gap = gap_t'(hold_limit) - gap_t'(hold_shared);
    hold_view.pool_gap = gap_t'(hold_pool) - gap_t'(pool_used) - gap_t'(hold_pair_ids);
    hold_view.forward_shared = '0;
    hold_view.forward_pool = '0;
    hold_view.forward_headroom = '0;
    hold_view.room = saturate(smaller(clip(hold_view.limit_gap), clip(hold_view.pool_gap)));
    hold_view.headroom_room = saturate(clip(gap_t'(hold_headroom_size) - gap_t'(hold_headroom)));
  end

  view_t view;

  always_ff @(posedge clk) begin
    view <= load_ahead ? ahead_view : hold_view;
  end

  assign room = view.room;
  assign headroom_room = view.headroom_room;

  // Arrival counts. The gaps with the forwarded charge are summed from registers, and only
  // the decided beat's own charge comes after its replica count.
  gap_t   limit_left;
  gap_t   pool_left;
  gap_t   room_before;
  count_t own_shared;
  count_t own_headroom;
  gap_t   room_after;

  assign limit_left = view.limit_gap - gap_t'(view.forward_shared);
  assign pool_left = view.pool_gap - gap_t'(view.forward_pool);
  assign room_before = (limit_left < pool_left) ? limit_left : pool_left;
  assign own_shared = (charge_valid && !charge_id_headroom) ? charge_ids : '0;
  assign own_headroom = (charge_valid && charge_id_headroom) ? charge_ids : '0;
  assign room_after = room_before - gap_t'(own_shared);

  assign arr_ids = view.shared + ids_t'(view.forward_shared) + ids_t'(own_shared);
  assign arr_id_headroom = view.headroom + ids_t'(view.forward_headroom) + ids_t'(own_headroom);
  assign arr_id_room = (room_after < 0) ? '0 : ids_t'(room_after);
  end else begin : g_lanes
    // Leaving ids per group, from the cancels and the pops
    count_t headroom_leave[NUM_GROUPS];
    count_t shared_leave  [NUM_GROUPS];

    always_comb begin
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        count_t leaving;
        leaving = '0;
        for (int unsigned k = 0; k < LANES; k++) begin
          if (reverse_on[k] && reverse_group[k] == group_t'(g)) leaving = leaving + reverse_ids[k];
        end
        for (int unsigned h = 0; h < HALVES; h++) begin
          leaving = leaving + count_t'(pop_onehot[h][g]);
        end
        headroom_leave[g] = take_from(headroom_ids[g], leaving);
        shared_leave[g]   = leaving - headroom_leave[g];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        shared_ids   <= '{default: '0};
        headroom_ids <= '{default: '0};
      end else begin
        for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
          ids_t to_headroom;
          ids_t to_shared;
          to_headroom = '0;
          to_shared   = '0;
          for (int unsigned k = 0; k < LANES; k++) begin
            if (charge_on[k] && charge_group[k] == group_t'(g)) begin
              if (charge_id_headroom[k]) to_headroom = to_headroom + ids_t'(charge_ids[k]);
              else to_shared = to_shared + ids_t'(charge_ids[k]);
            end
          end
          headroom_ids[g] <= headroom_ids[g] - ids_t'(headroom_leave[g]) + to_headroom;
          shared_ids[g]   <= shared_ids[g] - ids_t'(shared_leave[g]) + to_shared;
        end
      end
    end

    // Pool use. The first source of a group gives back that group's shared ids.
    localparam int unsigned SOURCES = LANES + HALVES;

    ids_t pool_back;
    ids_t pool_taken;

    always_comb begin
      logic   source_on   [SOURCES];
      group_t source_group[SOURCES];
      for (int unsigned k = 0; k < LANES; k++) begin
        source_on[k] = reverse_on[k];
        source_group[k] = reverse_group[k];
      end
      for (int unsigned h = 0; h < HALVES; h++) begin
        source_on[LANES+h] = pop_valid[h];
        source_group[LANES+h] = pop_group[h];
      end
      pool_back = '0;
      for (int unsigned s = 0; s < SOURCES; s++) begin
        logic first;
        first = source_on[s];
        for (int unsigned j = 0; j < s; j++) begin
          if (source_on[j] && source_group[j] == source_group[s]) first = 1'b0;
        end
        if (first) pool_back = pool_back + ids_t'(shared_leave[source_group[s]]);
      end
      pool_taken = '0;
      for (int unsigned k = 0; k < LANES; k++) begin
        if (charge_on[k] && !charge_id_headroom[k]) pool_taken = pool_taken + ids_t'(charge_ids[k]);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pool_used <= '0;
      end else begin
        pool_used <= pool_used - pool_back + pool_taken;
      end
    end

    // Cancels of this cycle as the next decisions see them, split on the headroom counts
    // before this cycle's pops
    count_t cancel_headroom[LANES];
    count_t cancel_shared  [LANES];
    gap_t   cancel_pool;

    always_comb begin
      cancel_pool = '0;
      for (int unsigned k = 0; k < LANES; k++) begin
        cancel_headroom[k] = reverse_valid[k] ?
            take_from(headroom_ids[reverse_group[k]], reverse_ids[k]) : '0;
        cancel_shared[k] = (reverse_valid[k] ? reverse_ids[k] : '0) - cancel_headroom[k];
        cancel_pool = cancel_pool + gap_t'(cancel_shared[k]);
      end
    end

    // Per-lane views, registered with the beats. The pool gap of a lane leaves out the largest
    // id count of the lane before, for its room and for its PFC arrival.
    view_t [LANES-1:0] view;
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      ids_t  ahead_shared;
      ids_t  ahead_headroom;
      gap_t  ahead_cancel_shared;
      gap_t  ahead_cancel_headroom;
      gap_t  own_shared;
      gap_t  own_headroom;
      gap_t  other_shared;
      gap_t  limit_after;
      gap_t  pool_after;
      gap_t  head_after;
      view_t ahead_view;
      ids_t  hold_shared;
      ids_t  hold_headroom;
      view_t hold_view;

      always_comb begin
        ahead_shared = pick(shared_ids, ahead_group_sel[l]);
        ahead_headroom = pick(headroom_ids, ahead_group_sel[l]);
        ahead_cancel_shared = '0;
        ahead_cancel_headroom = '0;
        own_shared = '0;
        own_headroom = '0;
        other_shared = '0;
        for (int unsigned k = 0; k < LANES; k++) begin
          if (reverse_valid[k] && reverse_group[k] == ahead_group[l]) begin
            ahead_cancel_shared   = ahead_cancel_shared + gap_t'(cancel_shared[k]);
            ahead_cancel_headroom = ahead_cancel_headroom + gap_t'(cancel_headroom[k]);
          end
          if (charge_valid[k] && charge_group[k] == ahead_group[l]) begin
            if (charge_id_headroom[k]) own_headroom = own_headroom + gap_t'(charge_ids[k]);
            else own_shared = own_shared + gap_t'(charge_ids[k]);
          end else if (charge_valid[k] && !charge_id_headroom[k]) begin
            other_shared = other_shared + gap_t'(charge_ids[k]);
          end
        end

        ahead_view.shared = ahead_shared - ids_t'(ahead_cancel_shared);
        ahead_view.headroom = ahead_headroom - ids_t'(ahead_cancel_headroom);
        ahead_view.limit_gap = gap_t'(ahead_limit[l]) - gap_t'(ahead_shared) + ahead_cancel_shared;
        ahead_view.pool_gap = gap_t'(ahead_pool[l]) - gap_t'(pool_used) + cancel_pool -
            gap_t'(ahead_pair_ids[l]);
        ahead_view.forward_shared = count_t'(own_shared);
        ahead_view.forward_pool = (COUNT_W + 1)'(unsigned'(own_shared + other_shared));
        ahead_view.forward_headroom = count_t'(own_headroom);
        limit_after = ahead_view.limit_gap - own_shared;
        pool_after = ahead_view.pool_gap - own_shared - other_shared;
        head_after = gap_t'(ahead_headroom_size[l]) - gap_t'(ahead_headroom) +
            ahead_cancel_headroom - own_headroom;
        ahead_view.room = saturate(smaller(clip(limit_after), clip(pool_after)));
        ahead_view.headroom_room = saturate(clip(head_after));

        hold_shared = pick(shared_ids, hold_group_sel[l]);
        hold_headroom = pick(headroom_ids, hold_group_sel[l]);
        hold_view.shared = hold_shared;
        hold_view.headroom = hold_headroom;
        hold_view.limit_gap = gap_t'(hold_limit[l]) - gap_t'(hold_shared);
        hold_view.pool_gap = gap_t'(hold_pool[l]) - gap_t'(pool_used) - gap_t'(hold_pair_ids[l]);
        hold_view.forward_shared = '0;
        hold_view.forward_pool = '0;
        hold_view.forward_headroom = '0;
        hold_view.room = saturate(smaller(clip(hold_view.limit_gap),
                                          clip(hold_view.pool_gap)));
        hold_view.headroom_room =
            saturate(clip(gap_t'(hold_headroom_size[l]) - gap_t'(hold_headroom)));
      end

      always_ff @(posedge clk) begin
        view[l] <= load_ahead ? ahead_view : hold_view;
      end

      assign room[l] = view[l].room;
      assign headroom_room[l] = view[l].headroom_room;

      // Arrival counts
      gap_t   limit_left;
      gap_t   pool_left;
      gap_t   room_before;
      gap_t   room_after;
      count_t own_now_shared;
      count_t own_now_headroom;

      assign pool_left = view[l].pool_gap - gap_t'(view[l].forward_pool);

      assign limit_left = view[l].limit_gap - gap_t'(view[l].forward_shared);
      assign room_before = (limit_left < pool_left) ? limit_left : pool_left;
      assign own_now_shared = (charge_valid[l] && !charge_id_headroom[l]) ? charge_ids[l] : '0;
      assign own_now_headroom = (charge_valid[l] && charge_id_headroom[l]) ? charge_ids[l] : '0;
      assign room_after = room_before - gap_t'(own_now_shared);

      assign arr_ids[l] = view[l].shared + ids_t'(view[l].forward_shared) + ids_t'(own_now_shared);
      assign arr_id_headroom[l] = view[l].headroom + ids_t'(view[l].forward_headroom) +
          ids_t'(own_now_headroom);
      assign arr_id_room[l] = (room_after < 0) ? '0 : ids_t'(room_after);
    end
  end

  assign ids_used = pool_used;

  // PFC scan
  gap_t scan_limit_gap;
  gap_t scan_pool_gap;
  gap_t scan_room;

  assign scan_ids = shared_ids[scan_group];
  assign scan_id_headroom = headroom_ids[scan_group];
  assign scan_limit_gap = gap_t'(scan_limit) - gap_t'(scan_ids);
  assign scan_pool_gap = gap_t'(live_pool) - gap_t'(pool_used);
  assign scan_room = (scan_limit_gap < scan_pool_gap) ? scan_limit_gap : scan_pool_gap;
  assign scan_id_room = (scan_room < 0) ? '0 : ids_t'(scan_room);

  // Statistics
  always_ff @(posedge clk) begin
    stat_ids <= shared_ids[stat_group];
    stat_id_headroom <= headroom_ids[stat_group];
  end

endmodule
