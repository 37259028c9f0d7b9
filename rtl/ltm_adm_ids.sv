// Replica ids of admission, per priority group in the shared id pool and in the group's id
// headroom. We work out the id rooms of a beat one cycle before its decision, from the
// counters plus the cancel and the charge that the decision stage makes in that cycle, so the
// decision only compares its replica count with two small registered rooms. The charge is
// known late in the cycle, so it meets the rooms through a select over every size it can have.
module ltm_adm_ids
  import ltm_pkg::*;
#(
    parameter int unsigned COUNT_W = $clog2(NUM_PORTS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Decision stage, the charge and the cancel take effect on commit
    input logic                 commit,
    input logic                 charge_valid,
    input group_t               charge_group,
    input logic   [COUNT_W-1:0] charge_ids,
    input logic                 charge_id_headroom,
    input logic                 reverse_valid,
    input group_t               reverse_group,
    input logic   [COUNT_W-1:0] reverse_ids,

    ltm_queue_if.adm queue,

    // Beat entering the decision stage, taken from the ahead side when it moves on and
    // from the hold side while the decision stage keeps it
    input logic                    load_ahead,
    input group_t                  ahead_group,
    input logic   [NUM_GROUPS-1:0] ahead_group_sel,
    input ids_t                    ahead_limit,
    input ids_t                    ahead_headroom_size,
    input ids_t                    ahead_pool,
    input logic   [NUM_GROUPS-1:0] hold_group_sel,
    input ids_t                    hold_limit,
    input ids_t                    hold_headroom_size,
    input ids_t                    hold_pool,

    // Rooms of the beat in the decision stage, saturated at NUM_PORTS
    output logic [COUNT_W-1:0] room,
    output logic [COUNT_W-1:0] headroom_room,

    // Counts of the decided beat's group after its charge, for the PFC arrival
    output ids_t arr_ids,
    output ids_t arr_id_room,
    output ids_t arr_id_headroom,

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
    ids_t   shared;
    ids_t   headroom;
    gap_t   limit_gap;
    gap_t   pool_gap;
    count_t forward_shared;
    count_t forward_pool;
    count_t forward_headroom;
    count_t room;
    count_t headroom_room;
  } view_t;

  ids_t shared_ids  [NUM_GROUPS];
  ids_t headroom_ids[NUM_GROUPS];
  ids_t pool_used;

  logic charge_on;
  logic reverse_on;

  assign charge_on  = commit && charge_valid;
  assign reverse_on = commit && reverse_valid;

  // Registered pops, one id each
  logic                    pop_valid;
  group_t                  pop_group;
  logic   [NUM_GROUPS-1:0] pop_onehot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop_valid  <= 1'b0;
      pop_onehot <= '0;
    end else begin
      pop_valid  <= queue.done_valid && queue.done_desc.mcast;
      pop_onehot <= '0;
      if (queue.done_valid && queue.done_desc.mcast) begin
        pop_onehot[{queue.done_desc.src_port, queue.done_desc.pri}] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    pop_group <= {queue.done_desc.src_port, queue.done_desc.pri};
  end

  // Ids leave headroom first, then shared, and the charge lands after them
  function automatic count_t take_from(input ids_t count, input count_t leaving);
    return (count < ids_t'(leaving)) ? count_t'(count) : leaving;
  endfunction

  count_t headroom_leave[NUM_GROUPS];
  count_t shared_leave  [NUM_GROUPS];

  always_comb begin
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      count_t leaving;
      leaving = ((reverse_on && reverse_group == group_t'(g)) ? reverse_ids : '0) +
          count_t'(pop_onehot[g]);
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
        charge_hit = charge_on && charge_group == group_t'(g);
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

  assign ids_used = pool_used;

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
  assign pool_clip = clip_after(gap_t'(ahead_pool) - gap_t'(pool_used), cancel_shared);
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
    ahead_view.forward_pool = charge_shared;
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
    hold_view.pool_gap = gap_t'(hold_pool) - gap_t'(pool_used);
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
