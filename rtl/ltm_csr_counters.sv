// Per-queue counters, eleven of 48 bits per queue in one RAM row. Events land in small
// per-queue delta registers, and a round-robin pass folds one queue per cycle into the RAM
// by read-modify-write, so a multicast decision that touches eight queues in one cycle
// loses nothing. A low-word read takes the fold slot of the cycle after its setup phase,
// returns RAM plus delta from the fold's sum after three wait states, and keeps the high
// half of that sum for the next high-word read.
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
    ltm_qevent_if.csr qevent,
    ltm_queue_if.mon queue,
    input breakout_e mode,
    input logic [NUM_PORTS-1:0] port_enable,
    input logic [NUM_QUEUES-1:0] storm
);

  localparam int unsigned NUM_KINDS = 11;
  localparam int unsigned KIND_W = 4;
  localparam int unsigned COUNT_W = 48;
  localparam int unsigned HIGH_W = COUNT_W - APB_DATA_W;
  localparam int unsigned ROW_W = NUM_KINDS * COUNT_W;

  // A pass visits every queue in 64 cycles and a counter read holds it for one cycle, at
  // most once in five, so a delta collects at most 80 cycles of events. We size the deltas
  // for 128 cycles. A cycle brings a queue one decision, one failure and one removal, so a
  // cause fed by two of them needs one bit more.
  localparam int unsigned HOLD_CYCLES = 128;
  localparam int unsigned MAX_LEN = 2 ** LEN_W - 1;
  localparam int unsigned PKTS_W = $clog2(HOLD_CYCLES + 1);
  localparam int unsigned PAIR_W = $clog2(2 * HOLD_CYCLES + 1);
  localparam int unsigned BYTES_W = $clog2(HOLD_CYCLES * MAX_LEN + 1);
  localparam int unsigned DROP_BYTES_W = $clog2(3 * HOLD_CYCLES * MAX_LEN + 1);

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
  typedef count_t [NUM_KINDS-1:0] row_t;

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

  // One cycle of events, registered at the unit boundary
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
    removal_e             removed;
    queue_t               removed_queue;
    logic [LEN_W-1:0]     removed_len;
  } events_t;

  function automatic delta_t increment(input events_t events, input queue_t q);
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
    logic removed;
    logic [LEN_W-1:0] kept_len;
    logic [LEN_W-1:0] dropped_len;
    logic [LEN_W-1:0] failed_len;
    logic [LEN_W-1:0] removed_len;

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
    removed = events.removed != REMOVED_NONE && events.removed_queue == q;

    kept_len = kept ? events.dec_len : '0;
    dropped_len = dropped ? events.dec_len : '0;
    failed_len = failed ? events.fail_len : '0;
    removed_len = removed ? events.removed_len : '0;

    result.enq_pkts = PKTS_W'(kept);
    result.enq_bytes = BYTES_W'(kept_len);
    result.mark_pkts = PKTS_W'(kept && events.dec_ce[port]);
    result.mark_bytes = events.dec_ce[port] ? BYTES_W'(kept_len) : '0;
    result.drop_bytes = DROP_BYTES_W'(dropped_len) + DROP_BYTES_W'(failed_len)
        + DROP_BYTES_W'(removed_len);
    result.drop_threshold = PKTS_W'(threshold);
    result.drop_lossless = PKTS_W'(lossless);
    result.drop_stream = PAIR_W'(stream) + PAIR_W'(failed);
    result.drop_port_down = PAIR_W'(down) + PAIR_W'(removed && events.removed == REMOVED_PORT_DOWN);
    result.drop_aged = PKTS_W'(removed && events.removed == REMOVED_AGED);
    result.drop_storm = PAIR_W'(storm_drop) + PAIR_W'(removed && events.removed == REMOVED_STORM);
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

  function automatic row_t widen(input delta_t d);
    row_t row;
    row[K_ENQ_PKTS] = COUNT_W'(d.enq_pkts);
    row[K_ENQ_BYTES] = COUNT_W'(d.enq_bytes);
    row[K_MARK_PKTS] = COUNT_W'(d.mark_pkts);
    row[K_MARK_BYTES] = COUNT_W'(d.mark_bytes);
    row[K_DROP_BYTES] = COUNT_W'(d.drop_bytes);
    row[K_DROP_THRESHOLD] = COUNT_W'(d.drop_threshold);
    row[K_DROP_LOSSLESS] = COUNT_W'(d.drop_lossless);
    row[K_DROP_STREAM] = COUNT_W'(d.drop_stream);
    row[K_DROP_PORT_DOWN] = COUNT_W'(d.drop_port_down);
    row[K_DROP_AGED] = COUNT_W'(d.drop_aged);
    row[K_DROP_STORM] = COUNT_W'(d.drop_storm);
    return row;
  endfunction

  // Address decode, offsets +0x58 to +0x7C of a slot are unmapped. The window starts at
  // 0x3000, half way into an 8 KiB block, so the queue number is the 128-byte slot number
  // with its top bit inverted.
  queue_t              addr_queue;
  logic   [KIND_W-1:0] addr_kind;
  logic                addr_high;
  logic                in_window;
  logic                read_start;

  assign addr_queue = {~paddr[12], paddr[11:7]};
  assign addr_kind = paddr[6:3];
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
  logic     [ NUM_PORTS-1:0] port_up;
  logic     [ NUM_PORTS-1:0] port_up_d1;
  logic     [ NUM_PORTS-1:0] port_up_d2;
  logic     [NUM_QUEUES-1:0] storm_d1;
  logic     [NUM_QUEUES-1:0] storm_d2;
  port_t                     pop_port;
  logic                      down_pop;
  logic                      storm_pop;
  removal_e                  removal;

  assign pop_port = port_of_queue(queue.pop_queue);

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
      down_pop  <= 1'b0;
      storm_pop <= 1'b0;
    end else begin
      storm_d1  <= storm;
      storm_d2  <= storm_d1;
      down_pop  <= queue.pop_valid && queue.pop_tier == TIER_MAINT && !port_up_d2[pop_port];
      storm_pop <= queue.pop_valid && queue.pop_tier == TIER_MAINT && storm_d2[queue.pop_queue];
    end
  end

  always_comb begin
    removal = REMOVED_NONE;
    if (queue.done_valid && queue.done_tier == TIER_AGE) begin
      removal = REMOVED_AGED;
    end else if (queue.done_valid && queue.done_tier == TIER_MAINT && down_pop) begin
      removal = REMOVED_PORT_DOWN;
    end else if (queue.done_valid && queue.done_tier == TIER_MAINT && storm_pop) begin
      removal = REMOVED_STORM;
    end
  end

  // Event register
  events_t ev;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev <= '0;
    end else begin
      ev.dec_valid     <= qevent.dec_valid;
      ev.dec_class     <= qevent.dec_class;
      ev.dec_kept      <= qevent.dec_kept;
      ev.dec_threshold <= qevent.dec_threshold;
      ev.dec_lossless  <= qevent.dec_lossless;
      ev.dec_stream    <= qevent.dec_stream;
      ev.dec_down      <= qevent.dec_down;
      ev.dec_storm     <= qevent.dec_storm;
      ev.dec_len       <= qevent.dec_len;
      ev.dec_ce        <= qevent.dec_ce;
      ev.fail_valid    <= qevent.fail_valid;
      ev.fail_class    <= qevent.fail_class;
      ev.fail_ports    <= qevent.fail_ports;
      ev.fail_len      <= qevent.fail_len;
      ev.removed       <= removal;
      ev.removed_queue <= queue.done_queue;
      ev.removed_len   <= queue.done_desc.len;
    end
  end

  // Fold slot, a counter read takes it in the cycle after its setup phase and the pass
  // waits one cycle
  logic                read_fold;
  queue_t              read_queue;
  logic   [KIND_W-1:0] read_kind;
  queue_t              pass_queue;
  queue_t              fold_queue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_fold  <= 1'b0;
      read_queue <= '0;
      read_kind  <= '0;
      pass_queue <= '0;
    end else begin
      read_fold <= read_start;
      if (read_start) begin
        read_queue <= addr_queue;
        read_kind  <= addr_kind;
      end
      if (!read_fold) begin
        pass_queue <= pass_queue + 1'b1;
      end
    end
  end

  assign fold_queue = read_fold ? read_queue : pass_queue;

  // Delta registers, the folded queue restarts from this cycle's events, which go with
  // its fold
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
        delta[q] <= '0;
      end else begin
        delta[q] <= add_delta(delta[q], inc[q]);
      end
    end
  end

  // Rows not written since reset read as zero
  logic [NUM_QUEUES-1:0] written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
    end else begin
      written[fold_queue] <= 1'b1;
    end
  end

  // Fold stage 1: RAM read issued, delta and this cycle's events taken
  logic                s1_valid;
  queue_t              s1_queue;
  logic                s1_read;
  logic   [KIND_W-1:0] s1_kind;
  logic                s1_fresh;
  delta_t              s1_delta;
  delta_t              s1_inc;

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
    s1_queue <= fold_queue;
    s1_kind  <= read_kind;
    s1_fresh <= !written[fold_queue];
    s1_delta <= fold_delta;
    s1_inc   <= increment(ev, fold_queue);
  end

  // Fold stage 2: RAM data back, or the row written in the last cycle when that was this
  // queue, because the RAM read met its write
  logic   [ ROW_W-1:0] ram_rd_data;
  logic                s2_valid;
  queue_t              s2_queue;
  logic                s2_read;
  logic   [KIND_W-1:0] s2_kind;
  row_t                s2_base;
  delta_t              s2_delta;

  logic                last_valid;
  queue_t              last_queue;
  row_t                last_row;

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
    s2_queue <= s1_queue;
    s2_kind  <= s1_kind;
    s2_delta <= add_delta(s1_delta, s1_inc);
    if (s1_fresh) begin
      s2_base <= '0;
    end else if (last_valid && last_queue == s1_queue) begin
      s2_base <= last_row;
    end else begin
      s2_base <= row_t'(ram_rd_data);
    end
  end

  // Fold stage 3: sum and write back. A fold of the same queue one cycle ahead has just
  // written, so its row replaces the base read before that write.
  row_t base;
  row_t sum;
  row_t wide_delta;

  always_comb begin
    base = (last_valid && last_queue == s2_queue) ? last_row : s2_base;
    wide_delta = widen(s2_delta);
    for (int unsigned k = 0; k < NUM_KINDS; k++) begin
      sum[k] = base[k] + wide_delta[k];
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
    last_queue <= s2_queue;
    last_row   <= sum;
  end

  ltm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(ROW_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (rst_n),
      .rd_addr(fold_queue),
      .rd_data(ram_rd_data),
      .wr_en  (s2_valid),
      .wr_addr(s2_queue),
      .wr_data(ROW_W'(sum))
  );

  // Read word and the held high half
  count_t              read_sum;
  logic   [HIGH_W-1:0] held_high;

  always_comb begin
    read_sum = '0;
    for (int unsigned k = 0; k < NUM_KINDS; k++) begin
      read_sum = read_sum | (sum[k] & {COUNT_W{s2_kind == KIND_W'(k)}});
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
