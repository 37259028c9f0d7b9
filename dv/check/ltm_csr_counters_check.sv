// Per-queue counters: every event reaches its counter, and no delta register overflows
module ltm_csr_counters_check
  import ltm_pkg::*;
#(
    parameter int unsigned PKTS_W = 8,
    parameter int unsigned PAIR_W = 9,
    parameter int unsigned BYTES_W = 21,
    parameter int unsigned DROP_BYTES_W = 23,
    localparam int unsigned NUM_KINDS = 11,
    localparam int unsigned ROW_KINDS = 6,
    localparam int unsigned COUNT_W = 48
) (
    input logic clk,
    input logic rst_n,

    // Event pins of each lane and pops of each half
    input logic      [     LANES-1:0]                dec_valid,
    input logic      [     LANES-1:0][  CLASS_W-1:0] dec_class,
    input logic      [     LANES-1:0][NUM_PORTS-1:0] dec_kept,
    input logic      [     LANES-1:0][NUM_PORTS-1:0] dec_threshold,
    input logic      [     LANES-1:0][NUM_PORTS-1:0] dec_lossless,
    input logic      [     LANES-1:0][NUM_PORTS-1:0] dec_stream,
    input logic      [     LANES-1:0][NUM_PORTS-1:0] dec_down,
    input logic      [     LANES-1:0][NUM_PORTS-1:0] dec_storm,
    input logic      [     LANES-1:0][    LEN_W-1:0] dec_len,
    input logic      [     LANES-1:0][NUM_PORTS-1:0] dec_ce,
    input logic      [     LANES-1:0]                fail_valid,
    input logic      [     LANES-1:0][  CLASS_W-1:0] fail_class,
    input logic      [     LANES-1:0][NUM_PORTS-1:0] fail_ports,
    input logic      [     LANES-1:0][    LEN_W-1:0] fail_len,
    input logic      [    HALVES-1:0]                pop_valid,
    input queue_t    [    HALVES-1:0]                pop_queue,
    input tier_e     [    HALVES-1:0]                pop_tier,
    input logic      [    HALVES-1:0]                done_valid,
    input queue_t    [    HALVES-1:0]                done_queue,
    input logic      [    HALVES-1:0][    LEN_W-1:0] done_len,
    input tier_e     [    HALVES-1:0]                done_tier,
    input breakout_e                                 mode,
    input logic      [ NUM_PORTS-1:0]                port_enable,
    input logic      [NUM_QUEUES-1:0]                storm,

    // Fold slot and RAM write, two rows per queue with kinds 0-5 and 6-10
    input logic [            QUEUE_W:0] fold_row,
    input logic                         wr_en,
    input logic [            QUEUE_W:0] wr_addr,
    input logic [ROW_KINDS*COUNT_W-1:0] wr_data
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Counters in slot order
  localparam int unsigned ENQ_PKTS = 0;
  localparam int unsigned ENQ_BYTES = 1;
  localparam int unsigned MARK_PKTS = 2;
  localparam int unsigned MARK_BYTES = 3;
  localparam int unsigned DROP_BYTES = 4;
  localparam int unsigned DROP_THRESHOLD = 5;
  localparam int unsigned DROP_LOSSLESS = 6;
  localparam int unsigned DROP_STREAM = 7;
  localparam int unsigned DROP_PORT_DOWN = 8;
  localparam int unsigned DROP_AGED = 9;
  localparam int unsigned DROP_STORM = 10;

  // Field limits of the delta registers
  function automatic longint unsigned limit_of(input int unsigned kind);
    case (kind)
      ENQ_BYTES, MARK_BYTES: return (64'd1 << BYTES_W) - 1;
      DROP_BYTES: return (64'd1 << DROP_BYTES_W) - 1;
      DROP_STREAM, DROP_PORT_DOWN, DROP_STORM: return (64'd1 << PAIR_W) - 1;
      default: return (64'd1 << PKTS_W) - 1;
    endcase
  endfunction

  // Removal class of a maintenance pop: the port state and the storm bits the scheduler saw
  // when it sampled the drain request, two cycles ahead of the pop
  logic            [ NUM_PORTS-1:0] up_1;
  logic            [ NUM_PORTS-1:0] up_2;
  logic            [ NUM_PORTS-1:0] up_3;
  logic            [NUM_QUEUES-1:0] storm_1;
  logic            [NUM_QUEUES-1:0] storm_2;
  logic            [    HALVES-1:0] down_pop;
  logic            [    HALVES-1:0] storm_pop;

  // Events of one cycle per queue, from the pins
  longint unsigned                  arriving  [NUM_QUEUES][NUM_KINDS];

  always_comb begin
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      for (int unsigned k = 0; k < NUM_KINDS; k++) arriving[q][k] = 0;
    end
    for (int unsigned l = 0; l < LANES; l++) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        queue_t q;
        q = {PORT_W'(p), dec_class[l]};
        if (dec_valid[l] && dec_kept[l][p]) begin
          arriving[q][ENQ_PKTS] += 1;
          arriving[q][ENQ_BYTES] += 64'(dec_len[l]);
          if (dec_ce[l][p]) begin
            arriving[q][MARK_PKTS] += 1;
            arriving[q][MARK_BYTES] += 64'(dec_len[l]);
          end
        end
        if (dec_valid[l] && (dec_threshold[l][p] || dec_lossless[l][p] || dec_stream[l][p]
                             || dec_down[l][p] || dec_storm[l][p])) begin
          arriving[q][DROP_BYTES] += 64'(dec_len[l]);
        end
        if (dec_valid[l] && dec_threshold[l][p]) arriving[q][DROP_THRESHOLD] += 1;
        if (dec_valid[l] && dec_lossless[l][p]) arriving[q][DROP_LOSSLESS] += 1;
        if (dec_valid[l] && dec_stream[l][p]) arriving[q][DROP_STREAM] += 1;
        if (dec_valid[l] && dec_down[l][p]) arriving[q][DROP_PORT_DOWN] += 1;
        if (dec_valid[l] && dec_storm[l][p]) arriving[q][DROP_STORM] += 1;
        q = {PORT_W'(p), fail_class[l]};
        if (fail_valid[l] && fail_ports[l][p]) begin
          arriving[q][DROP_BYTES] += 64'(fail_len[l]);
          arriving[q][DROP_STREAM] += 1;
        end
      end
    end
    for (int unsigned h = 0; h < HALVES; h++) begin
      if (done_valid[h] && done_tier[h] == TIER_AGE) begin
        arriving[done_queue[h]][DROP_BYTES] += 64'(done_len[h]);
        arriving[done_queue[h]][DROP_AGED] += 1;
      end else if (done_valid[h] && done_tier[h] == TIER_MAINT && down_pop[h]) begin
        arriving[done_queue[h]][DROP_BYTES] += 64'(done_len[h]);
        arriving[done_queue[h]][DROP_PORT_DOWN] += 1;
      end else if (done_valid[h] && done_tier[h] == TIER_MAINT && storm_pop[h]) begin
        arriving[done_queue[h]][DROP_BYTES] += 64'(done_len[h]);
        arriving[done_queue[h]][DROP_STORM] += 1;
      end
    end
  end

  // Pending events per queue since its last fold, and the counters those folds should write
  longint unsigned                         staged         [NUM_QUEUES] [NUM_KINDS];
  longint unsigned                         pending        [NUM_QUEUES] [NUM_KINDS];
  longint unsigned                         total          [NUM_QUEUES] [NUM_KINDS];
  logic            [ROW_KINDS*COUNT_W-1:0] expected_row   [         2];
  logic            [                  1:0] expected_valid;
  logic                                    overflow;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        for (int unsigned k = 0; k < NUM_KINDS; k++) begin
          staged[q][k]  <= 0;
          pending[q][k] <= 0;
          total[q][k]   <= 0;
        end
      end
      up_1 <= '0;
      up_2 <= '0;
      up_3 <= '0;
      storm_1 <= '0;
      storm_2 <= '0;
      down_pop <= '0;
      storm_pop <= '0;
      expected_valid <= '0;
      overflow <= 1'b0;
    end else begin
      overflow <= 1'b0;
      expected_row[0] <= '0;
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        for (int unsigned k = 0; k < NUM_KINDS; k++) begin
          longint unsigned held;
          int unsigned slot;
          held = pending[q][k] + staged[q][k];
          slot = (k < ROW_KINDS) ? k : k - ROW_KINDS;
          if (held > limit_of(k)) overflow <= 1'b1;
          if (fold_row == {queue_t'(q), k >= ROW_KINDS}) begin
            pending[q][k] <= 0;
            total[q][k] <= (total[q][k] + held) & ((64'd1 << COUNT_W) - 1);
            expected_row[0][slot*COUNT_W+:COUNT_W] <= COUNT_W'(total[q][k] + held);
          end else begin
            pending[q][k] <= held;
          end
          staged[q][k] <= arriving[q][k];
        end
      end
      expected_row[1] <= expected_row[0];
      expected_valid  <= {expected_valid[0], 1'b1};
      for (int unsigned h = 0; h < HALVES; h++) begin
        down_pop[h] <= pop_valid[h] && pop_tier[h] == TIER_MAINT && !up_3[port_of_queue(
            pop_queue[h]
        )];
        storm_pop[h] <= pop_valid[h] && pop_tier[h] == TIER_MAINT && storm_2[pop_queue[h]];
      end
      up_3 <= up_2;
      up_2 <= up_1;
      up_1 <= port_enable & ports_of_mode(mode);
      storm_2 <= storm_1;
      storm_1 <= storm;
    end
  end

  // A delta never holds more than its width, and every fold writes every event it owes
  a_delta_in_range :
  assert property (!overflow);
  a_fold_exact :
  assert property (wr_en && expected_valid[1] |-> wr_data == expected_row[1]);
  a_fold_every_cycle :
  assert property (expected_valid[1] |-> wr_en);
  a_fold_order :
  assert property (wr_en |-> wr_addr == $past(fold_row, 2));

  // The decision masks are disjoint, so a port counts a packet once
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      a_port_one_cause :
      assert property (dec_valid[l] |-> $onehot0(
          {
            dec_kept[l][p],
            dec_threshold[l][p],
            dec_lossless[l][p],
            dec_stream[l][p],
            dec_down[l][p],
            dec_storm[l][p]
          }
      ));
    end
  end

  // A half removes only its own queues
  for (genvar h = 0; h < HALVES; h++) begin : g_half
    a_pop_own_half :
    assert property (pop_valid[h] |-> half_of_queue(pop_queue[h]) == half_t'(h));
    a_done_own_half :
    assert property (done_valid[h] |-> half_of_queue(done_queue[h]) == half_t'(h));
  end

endmodule
