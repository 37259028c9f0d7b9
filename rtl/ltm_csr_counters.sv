// Per-queue counters, eleven of 48 bits per queue in two RAM rows, the first six in one and
// the other five in the next. Events land in small per-queue delta registers, and a
// round-robin pass folds one row per cycle into the RAM by read-modify-write, so a multicast
// decision that touches eight queues in one cycle loses nothing. A low-word read takes the
// fold slot of the cycle after its setup phase for the row of its counter, returns RAM plus
// delta from the fold's sum after three wait states, and keeps the high half of that sum for
// the next high-word read. The two-lane build feeds the deltas from both lanes' decisions
// and both halves' pops.
module ltm_csr_counters
  import ltm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Setup phase
    input  logic                  setup,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    output logic                  hit,
    output logic                  slow_read,
    output logic [APB_DATA_W-1:0] read_data,

    // Events, the block's own port settings and the queues in a pause storm
    ltm_qevent_if.csr qevent[LANES],
    ltm_queue_if.mon queue[HALVES],
    input breakout_e mode,
    input logic [NUM_PORTS-1:0] port_enable,
    input logic [NUM_QUEUES-1:0] storm
);

  localparam int unsigned NUM_KINDS = 11;
  localparam int unsigned KIND_W = 4;
  localparam int unsigned COUNT_W = 48;
  localparam int unsigned HIGH_W = COUNT_W - APB_DATA_W;

  // Two rows per queue fill all 128 words of the register files, where one row of all
  // eleven counters would leave half of every macro empty
  localparam int unsigned ROW_KINDS = 6;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned ROW_W = ROW_KINDS * COUNT_W;
  localparam int unsigned NUM_ROWS = 2 * NUM_QUEUES;

  // A pass visits every row in 128 cycles and a counter read holds it for one cycle, at
  // most once in five, so a delta collects at most 160 cycles of events. A cycle brings a
  // queue one decision and one failure per lane and one removal, because a queue belongs to
  // one half. A cause fed by decisions and failures or removals takes 2 x LANES per cycle.
  localparam int unsigned HOLD_CYCLES = 160;
  localparam int unsigned MAX_LEN = 2 ** LEN_W - 1;
  localparam int unsigned PKTS_W = $clog2(LANES * HOLD_CYCLES + 1);
  localparam int unsigned PAIR_W = $clog2(2 * LANES * HOLD_CYCLES + 1);
  localparam int unsigned BYTES_W = $clog2(LANES * HOLD_CYCLES * MAX_LEN + 1);
  localparam int unsigned DROP_BYTES_W = $clog2((2 * LANES + 1) * HOLD_CYCLES * MAX_LEN + 1);

  // Counter window 0x3000 to 0x4FFF, paddr[15:12]
  localparam logic [3:0] WINDOW_LOW = 4'h3;
  localparam logic [3:0] WINDOW_HIGH = 4'h4;

  // Counters of a row, in slot order
  localparam int unsigned K_ENQ_PKTS = 0;
  localparam int unsigned K_ENQ_BYTES = 1;
  localparam int unsigned K_MARK_PKTS = 2;
  localparam int unsigned K_MARK_BYTES = 3;
  localparam int unsigned K_DROP_BYTES = 4;
  localparam int unsigned K_DROP_THRESHOLD = 5;
  localparam int unsigned K_DROP_LOSSLESS = 6;
  localparam int unsigned K_DROP_STREAM = 7;
  localparam int unsigned K_DROP_PORT_DOWN = 8;
  localparam int unsigned K_DROP_AGED = 9;
  localparam int unsigned K_DROP_STORM = 10;

  typedef logic [COUNT_W-1:0] count_t;
  typedef count_t [NUM_KINDS-1:0] counts_t;
  typedef count_t [ROW_KINDS-1:0] row_t;
  typedef logic [QUEUE_W:0] row_addr_t;

  typedef struct packed {
    logic [PKTS_W-1:0]       enq_pkts;
    logic [BYTES_W-1:0]      enq_bytes;
    logic [PKTS_W-1:0]       mark_pkts;
    logic [BYTES_W-1:0]      mark_bytes;
    logic [DROP_BYTES_W-1:0] drop_bytes;
    logic [PKTS_W-1:0]       drop_threshold;
    logic [PKTS_W-1:0]       drop_lossless;
    logic [PAIR_W-1:0]       drop_stream;
    logic [PAIR_W-1:0]       drop_port_down;
    logic [PKTS_W-1:0]       drop_aged;
    logic [PAIR_W-1:0]       drop_storm;
  } delta_t;

  // Cause of a packet removed by a maintenance pop
  typedef enum logic [1:0] {
    REMOVED_NONE,
    REMOVED_AGED,
    REMOVED_PORT_DOWN,
    REMOVED_STORM
  } removal_e;

  // One cycle of events, registered at the unit boundary: the decision and the failure
  // report of each lane, and the removal of each half
  typedef struct packed {
    logic                 dec_valid;
    logic [CLASS_W-1:0]   dec_class;
    logic [NUM_PORTS-1:0] dec_kept;
    logic [NUM_PORTS-1:0] dec_threshold;
    logic [NUM_PORTS-1:0] dec_lossless;
    logic [NUM_PORTS-1:0] dec_stream;
    logic [NUM_PORTS-1:0] dec_down;
    logic [NUM_PORTS-1:0] dec_storm;
    logic [LEN_W-1:0]     dec_len;
    logic [NUM_PORTS-1:0] dec_ce;
    logic                 fail_valid;
    logic [CLASS_W-1:0]   fail_class;
    logic [NUM_PORTS-1:0] fail_ports;
    logic [LEN_W-1:0]     fail_len;
  } lane_events_t;

  typedef struct packed {
    removal_e         removed;
    queue_t           removed_queue;
    logic [LEN_W-1:0] removed_len;
  } half_events_t;

  typedef struct packed {
    lane_events_t [LANES-1:0]  lane;
    half_events_t [HALVES-1:0] half;
  } events_t;

  function automatic delta_t lane_increment(input lane_events_t events, input queue_t q);
    delta_t result;
    port_t port;
    logic ours;
    logic kept;
    logic threshold;
    logic lossless;
    logic stream;
    logic down;
    logic storm_drop;
    logic dropped;
    logic failed;
    logic [LEN_W-1:0] kept_len;
    logic [LEN_W-1:0] dropped_len;
    logic [LEN_W-1:0] failed_len;

    port = port_of_queue(q);
    ours = events.dec_valid && events.dec_class == q[CLASS_W-1:0];
    kept = ours && events.dec_kept[port];
    threshold = ours && events.dec_threshold[port];
    lossless = ours && events.dec_lossless[port];
    stream = ours && events.dec_stream[port];
    down = ours && events.dec_down[port];
    storm_drop = ours && events.dec_storm[port];
    dropped = threshold || lossless || stream || down || storm_drop;
    failed = events.fail_valid && events.fail_class == q[CLASS_W-1:0] && events.fail_ports[port];

    kept_len = kept ? events.dec_len : '0;
    dropped_len = dropped ? events.dec_len : '0;
    failed_len = failed ? events.fail_len : '0;

    result = '0;
    result.enq_pkts = PKTS_W'(kept);
    result.enq_bytes = BYTES_W'(kept_len);
    result.mark_pkts = PKTS_W'(kept && events.dec_ce[port]);
    result.mark_bytes = events.dec_ce[port] ? BYTES_W'(kept_len) : '0;
    result.drop_bytes = DROP_BYTES_W'(dropped_len) + DROP_BYTES_W'(failed_len);
    result.drop_threshold = PKTS_W'(threshold);
    result.drop_lossless = PKTS_W'(lossless);
    result.drop_stream = PAIR_W'(stream) + PAIR_W'(failed);
    result.drop_port_down = PAIR_W'(down);
    result.drop_storm = PAIR_W'(storm_drop);
    return result;
  endfunction

  function automatic delta_t removal_increment(input half_events_t events, input queue_t q);
    delta_t result;
    logic   removed;
    removed = events.removed != REMOVED_NONE && events.removed_queue == q;
    result = '0;
    result.drop_bytes = removed ? DROP_BYTES_W'(events.removed_len) : '0;
    result.drop_port_down = PAIR_W'(removed && events.removed == REMOVED_PORT_DOWN);
    result.drop_aged = PKTS_W'(removed && events.removed == REMOVED_AGED);
    result.drop_storm = PAIR_W'(removed && events.removed == REMOVED_STORM);
    return result;
  endfunction

  function automatic delta_t add_delta(input delta_t a, input delta_t b);
    delta_t total;
    total.enq_pkts = a.enq_pkts + b.enq_pkts;
    total.enq_bytes = a.enq_bytes + b.enq_bytes;
    total.mark_pkts = a.mark_pkts + b.mark_pkts;
    total.mark_bytes = a.mark_bytes + b.mark_bytes;
    total.drop_bytes = a.drop_bytes + b.drop_bytes;
    total.drop_threshold = a.drop_threshold + b.drop_threshold;
    total.drop_lossless = a.drop_lossless + b.drop_lossless;
    total.drop_stream = a.drop_stream + b.drop_stream;
    total.drop_port_down = a.drop_port_down + b.drop_port_down;
    total.drop_aged = a.drop_aged + b.drop_aged;
    total.drop_storm = a.drop_storm + b.drop_storm;
    return total;
  endfunction

  // Events of one queue in one cycle. Only the half that owns the queue can remove from it.
  function automatic delta_t increment(input events_t events, input queue_t q);
    delta_t result;
    result = removal_increment(events.half[half_of_queue(q)], q);
    for (int unsigned l = 0; l < LANES; l++) begin
      result = add_delta(result, lane_increment(events.lane[l], q));
    end
    return result;
  endfunction

  function automatic counts_t widen(input delta_t d);
    counts_t counts;
    counts[K_ENQ_PKTS] = COUNT_W'(d.enq_pkts);
    counts[K_ENQ_BYTES] = COUNT_W'(d.enq_bytes);
    counts[K_MARK_PKTS] = COUNT_W'(d.mark_pkts);
    counts[K_MARK_BYTES] = COUNT_W'(d.mark_bytes);
    counts[K_DROP_BYTES] = COUNT_W'(d.drop_bytes);
    counts[K_DROP_THRESHOLD] = COUNT_W'(d.drop_threshold);
    counts[K_DROP_LOSSLESS] = COUNT_W'(d.drop_lossless);
    counts[K_DROP_STREAM] = COUNT_W'(d.drop_stream);
    counts[K_DROP_PORT_DOWN] = COUNT_W'(d.drop_port_down);
    counts[K_DROP_AGED] = COUNT_W'(d.drop_aged);
    counts[K_DROP_STORM] = COUNT_W'(d.drop_storm);
    return counts;
  endfunction

  // Fields of one row, those of the other row cleared
  function automatic delta_t row_fields(input delta_t d, input logic second);
    delta_t kept;
    kept = '0;
    if (second) begin
      kept.drop_lossless  = d.drop_lossless;
      kept.drop_stream    = d.drop_stream;
      kept.drop_port_down = d.drop_port_down;
      kept.drop_aged      = d.drop_aged;
      kept.drop_storm     = d.drop_storm;
    end else begin
      kept.enq_pkts       = d.enq_pkts;
      kept.enq_bytes      = d.enq_bytes;
      kept.mark_pkts      = d.mark_pkts;
      kept.mark_bytes     = d.mark_bytes;
      kept.drop_bytes     = d.drop_bytes;
      kept.drop_threshold = d.drop_threshold;
    end
    return kept;
  endfunction

  // A delta reduced to one row's fields has zeros in every kind of the other row, so each
  // slot can OR its two kinds instead of selecting by row
  function automatic row_t row_delta(input delta_t d);
    counts_t counts;
    row_t row;
    counts = widen(d);
    for (int unsigned slot = 0; slot < ROW_KINDS; slot++) begin
      row[slot] = counts[slot];
      if (slot + ROW_KINDS < NUM_KINDS) begin
        row[slot] = row[slot] | counts[slot+ROW_KINDS];
      end
    end
    return row;
  endfunction

  // Address decode, offsets +0x58 to +0x7C of a slot are unmapped. The window starts at
  // 0x3000, half way into an 8 KiB block, so the queue number is the 128-byte slot number
  // with its top bit inverted.
  queue_t              addr_queue;
  logic   [KIND_W-1:0] addr_kind;
  logic                addr_second;
  logic   [SLOT_W-1:0] addr_slot;
  logic                addr_high;
  logic                in_window;
  logic                read_start;

  assign addr_queue = {~paddr[12], paddr[11:7]};
  assign addr_kind = paddr[6:3];
  assign addr_second = addr_kind >= KIND_W'(ROW_KINDS);
  assign addr_slot = SLOT_W'(addr_second ? addr_kind - KIND_W'(ROW_KINDS) : addr_kind);
  assign addr_high = paddr[2];
  assign in_window = paddr[15:12] == WINDOW_LOW || paddr[15:12] == WINDOW_HIGH;
  assign hit = in_window && paddr[1:0] == 2'b00 && addr_kind < KIND_W'(NUM_KINDS);
  assign slow_read = hit && !pwrite && !addr_high;
  assign read_start = setup && slow_read;

  // Removal class of a maintenance pop, from the queue's state when the scheduler sampled
  // its drain request, two cycles ahead of the pop. The port state mirrors the calendar's
  // registered port.up, so it needs one stage more than the storm bits. The calendar takes
  // up a new mode only at the end of its sequence, but a mode change needs every port it
  // touches drained, so no pop sees the difference.
  logic     [ NUM_PORTS-1:0]                port_up;
  logic     [ NUM_PORTS-1:0]                port_up_d1;
  logic     [ NUM_PORTS-1:0]                port_up_d2;
  logic     [NUM_QUEUES-1:0]                storm_d1;
  logic     [NUM_QUEUES-1:0]                storm_d2;
  logic     [    HALVES-1:0]                down_pop;
  logic     [    HALVES-1:0]                storm_pop;
  removal_e [    HALVES-1:0]                removal;

  // Pops of each half and events of each lane, out of the interface arrays
  logic     [    HALVES-1:0]                pop_valid;
  queue_t   [    HALVES-1:0]                pop_queue;
  tier_e    [    HALVES-1:0]                pop_tier;
  logic     [    HALVES-1:0]                done_valid;
  queue_t   [    HALVES-1:0]                done_queue;
  tier_e    [    HALVES-1:0]                done_tier;
  logic     [    HALVES-1:0][    LEN_W-1:0] done_len;

  logic     [     LANES-1:0]                dec_valid;
  logic     [     LANES-1:0][  CLASS_W-1:0] dec_class;
  logic     [     LANES-1:0][NUM_PORTS-1:0] dec_kept;
  logic     [     LANES-1:0][NUM_PORTS-1:0] dec_threshold;
  logic     [     LANES-1:0][NUM_PORTS-1:0] dec_lossless;
  logic     [     LANES-1:0][NUM_PORTS-1:0] dec_stream;
  logic     [     LANES-1:0][NUM_PORTS-1:0] dec_down;
  logic     [     LANES-1:0][NUM_PORTS-1:0] dec_storm;
  logic     [     LANES-1:0][    LEN_W-1:0] dec_len;
  logic     [     LANES-1:0][NUM_PORTS-1:0] dec_ce;
  logic     [     LANES-1:0]                fail_valid;
  logic     [     LANES-1:0][  CLASS_W-1:0] fail_class;
  logic     [     LANES-1:0][NUM_PORTS-1:0] fail_ports;
  logic     [     LANES-1:0][    LEN_W-1:0] fail_len;

  for (genvar h = 0; h < HALVES; h++) begin : g_half
    assign pop_valid[h]  = queue[h].pop_valid;
    assign pop_queue[h]  = queue[h].pop_queue;
    assign pop_tier[h]   = queue[h].pop_tier;
    assign done_valid[h] = queue[h].done_valid;
    assign done_queue[h] = queue[h].done_queue;
    assign done_tier[h]  = queue[h].done_tier;
    assign done_len[h]   = queue[h].done_desc.len;
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign dec_valid[l]     = qevent[l].dec_valid;
    assign dec_class[l]     = qevent[l].dec_class;
    assign dec_kept[l]      = qevent[l].dec_kept;
    assign dec_threshold[l] = qevent[l].dec_threshold;
    assign dec_lossless[l]  = qevent[l].dec_lossless;
    assign dec_stream[l]    = qevent[l].dec_stream;
    assign dec_down[l]      = qevent[l].dec_down;
    assign dec_storm[l]     = qevent[l].dec_storm;
    assign dec_len[l]       = qevent[l].dec_len;
    assign dec_ce[l]        = qevent[l].dec_ce;
    assign fail_valid[l]    = qevent[l].fail_valid;
    assign fail_class[l]    = qevent[l].fail_class;
    assign fail_ports[l]    = qevent[l].fail_ports;
    assign fail_len[l]      = qevent[l].fail_len;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_up    <= '0;
      port_up_d1 <= '0;
      port_up_d2 <= '0;
    end else begin
      port_up    <= port_enable & ports_of_mode(mode);
      port_up_d1 <= port_up;
      port_up_d2 <= port_up_d1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      storm_d1  <= '0;
      storm_d2  <= '0;
      down_pop  <= '0;
      storm_pop <= '0;
    end else begin
      storm_d1 <= storm;
      storm_d2 <= storm_d1;
      for (int unsigned h = 0; h < HALVES; h++) begin
        down_pop[h] <= pop_valid[h] && pop_tier[h] == TIER_MAINT && !port_up_d2[port_of_queue(
            pop_queue[h]
        )];
        storm_pop[h] <= pop_valid[h] && pop_tier[h] == TIER_MAINT && storm_d2[pop_queue[h]];
      end
    end
  end

  always_comb begin
    for (int unsigned h = 0; h < HALVES; h++) begin
      removal[h] = REMOVED_NONE;
      if (done_valid[h] && done_tier[h] == TIER_AGE) begin
        removal[h] = REMOVED_AGED;
      end else if (done_valid[h] && done_tier[h] == TIER_MAINT && down_pop[h]) begin
        removal[h] = REMOVED_PORT_DOWN;
      end else if (done_valid[h] && done_tier[h] == TIER_MAINT && storm_pop[h]) begin
        removal[h] = REMOVED_STORM;
      end
    end
  end

  // Event register
  events_t ev;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev <= '0;
    end else begin
      for (int unsigned l = 0; l < LANES; l++) begin
        ev.lane[l] <= '{
            dec_valid: dec_valid[l],
            dec_class: dec_class[l],
            dec_kept: dec_kept[l],
            dec_threshold: dec_threshold[l],
            dec_lossless: dec_lossless[l],
            dec_stream: dec_stream[l],
            dec_down: dec_down[l],
            dec_storm: dec_storm[l],
            dec_len: dec_len[l],
            dec_ce: dec_ce[l],
            fail_valid: fail_valid[l],
            fail_class: fail_class[l],
            fail_ports: fail_ports[l],
            fail_len: fail_len[l]
        };
      end
      for (int unsigned h = 0; h < HALVES; h++) begin
        ev.half[h] <= '{
            removed: removal[h],
            removed_queue: done_queue[h],
            removed_len: done_len[h]
        };
      end
    end
  end

  // Fold slot, a counter read takes it in the cycle after its setup phase and the pass
  // waits one cycle
  logic                   read_fold;
  row_addr_t              read_row;
  logic      [SLOT_W-1:0] read_slot;
  row_addr_t              pass_row;
  row_addr_t              fold_row;
  queue_t                 fold_queue;
  logic                   fold_second;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_fold <= 1'b0;
      read_row  <= '0;
      read_slot <= '0;
      pass_row  <= '0;
    end else begin
      read_fold <= read_start;
      if (read_start) begin
        read_row  <= {addr_queue, addr_second};
        read_slot <= addr_slot;
      end
      if (!read_fold) begin
        pass_row <= pass_row + 1'b1;
      end
    end
  end

  assign fold_row = read_fold ? read_row : pass_row;
  assign fold_queue = fold_row[QUEUE_W:1];
  assign fold_second = fold_row[0];

  // Delta registers, the folded row's fields restart from this cycle's events, which go
  // with its fold
  delta_t                  delta      [NUM_QUEUES];
  delta_t                  inc        [NUM_QUEUES];
  logic   [NUM_QUEUES-1:0] fold_hit;
  delta_t                  fold_delta;

  always_comb begin
    fold_delta = '0;
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      inc[q] = increment(ev, queue_t'(q));
      fold_hit[q] = fold_queue == queue_t'(q);
      fold_delta = fold_delta | (delta[q] & delta_t'({$bits(delta_t) {fold_hit[q]}}));
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_delta
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        delta[q] <= '0;
      end else if (fold_hit[q]) begin
        delta[q] <= row_fields(add_delta(delta[q], inc[q]), !fold_second);
      end else begin
        delta[q] <= add_delta(delta[q], inc[q]);
      end
    end
  end

  // Rows not written since reset read as zero
  logic [NUM_ROWS-1:0] written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
    end else begin
      written[fold_row] <= 1'b1;
    end
  end

  // Fold stage 1: RAM read issued, delta and this cycle's events taken
  logic                   s1_valid;
  row_addr_t              s1_row;
  logic                   s1_read;
  logic      [SLOT_W-1:0] s1_slot;
  logic                   s1_fresh;
  delta_t                 s1_delta;
  delta_t                 s1_inc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_read  <= 1'b0;
    end else begin
      s1_valid <= 1'b1;
      s1_read  <= read_fold;
    end
  end

  always_ff @(posedge clk) begin
    s1_row   <= fold_row;
    s1_slot  <= read_slot;
    s1_fresh <= !written[fold_row];
    s1_delta <= row_fields(fold_delta, fold_second);
    s1_inc   <= row_fields(increment(ev, fold_queue), fold_second);
  end

  // Fold stage 2: RAM data back, or the row written in the last cycle when it is this row,
  // because the RAM read met its write
  logic      [ ROW_W-1:0] ram_rd_data;
  logic                   s2_valid;
  row_addr_t              s2_row;
  logic                   s2_read;
  logic      [SLOT_W-1:0] s2_slot;
  row_t                   s2_base;
  delta_t                 s2_delta;

  logic                   last_valid;
  row_addr_t              last_addr;
  row_t                   last_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_read  <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
      s2_read  <= s1_read;
    end
  end

  always_ff @(posedge clk) begin
    s2_row   <= s1_row;
    s2_slot  <= s1_slot;
    s2_delta <= add_delta(s1_delta, s1_inc);
    if (s1_fresh) begin
      s2_base <= '0;
    end else if (last_valid && last_addr == s1_row) begin
      s2_base <= last_row;
    end else begin
      s2_base <= row_t'(ram_rd_data);
    end
  end

  // Fold stage 3: sum and write back. A fold of the same row one cycle ahead has just
  // written, so its row replaces the base read before that write.
  row_t base;
  row_t sum;
  row_t wide_delta;

  always_comb begin
    base = (last_valid && last_addr == s2_row) ? last_row : s2_base;
    wide_delta = row_delta(s2_delta);
    for (int unsigned slot = 0; slot < ROW_KINDS; slot++) begin
      sum[slot] = base[slot] + wide_delta[slot];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
    end else begin
      last_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    last_addr <= s2_row;
    last_row  <= sum;
  end

  ltm_ram_1r1w #(
      .DEPTH(NUM_ROWS),
      .WIDTH(ROW_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (rst_n),
      .rd_addr(fold_row),
      .rd_data(ram_rd_data),
      .wr_en  (s2_valid),
      .wr_addr(s2_row),
      .wr_data(ROW_W'(sum))
  );

  // Read word and the held high half
  count_t              read_sum;
  logic   [HIGH_W-1:0] held_high;

  always_comb begin
    read_sum = '0;
    for (int unsigned slot = 0; slot < ROW_KINDS; slot++) begin
      read_sum = read_sum | (sum[slot] & {COUNT_W{s2_slot == SLOT_W'(slot)}});
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_data <= '0;
      held_high <= '0;
    end else if (setup) begin
      read_data <= (hit && !pwrite && addr_high) ? APB_DATA_W'(held_high) : '0;
    end else if (s2_read) begin
      read_data <= read_sum[APB_DATA_W-1:0];
      held_high <= read_sum[COUNT_W-1:APB_DATA_W];
    end
  end

endmodule
