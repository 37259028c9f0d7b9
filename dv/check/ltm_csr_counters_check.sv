// Per-queue counters: every event reaches its counter, and no delta register overflows
module ltm_csr_counters_check
  import ltm_pkg::*;
#(
    parameter int unsigned PKTS_W = 8,
    parameter int unsigned OTHER_W = 9,
    parameter int unsigned ENQ_BYTES_W = 21,
    parameter int unsigned DROP_BYTES_W = 23,
    localparam int unsigned NUM_KINDS = 7,
    localparam int unsigned COUNT_W = 48
) (
    input logic clk,
    input logic rst_n,

    // Event pins
    input logic                         dec_valid,
    input logic        [   CLASS_W-1:0] dec_class,
    input logic        [ NUM_PORTS-1:0] dec_kept,
    input logic        [ NUM_PORTS-1:0] dec_dropped,
    input drop_cause_e                  dec_cause,
    input logic        [     LEN_W-1:0] dec_len,
    input logic                         dec_ce,
    input logic                         fail_valid,
    input logic        [   CLASS_W-1:0] fail_class,
    input logic        [ NUM_PORTS-1:0] fail_ports,
    input logic        [     LEN_W-1:0] fail_len,
    input logic                         pop_valid,
    input queue_t                       pop_queue,
    input tier_e                        pop_tier,
    input logic                         done_valid,
    input queue_t                       done_queue,
    input logic        [     LEN_W-1:0] done_len,
    input tier_e                        done_tier,
    input logic        [NUM_QUEUES-1:0] storm,

    // Fold slot and RAM write
    input queue_t                         fold_queue,
    input logic                           wr_en,
    input queue_t                         wr_addr,
    input logic   [NUM_KINDS*COUNT_W-1:0] wr_data
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Field limits of the delta registers, in counter order
  function automatic longint unsigned limit_of(input int unsigned kind);
    case (kind)
      1: return (64'd1 << ENQ_BYTES_W) - 1;
      3: return (64'd1 << DROP_BYTES_W) - 1;
      6: return (64'd1 << OTHER_W) - 1;
      default: return (64'd1 << PKTS_W) - 1;
    endcase
  endfunction

  // Events of one cycle per queue, from the pins
  longint unsigned                  arriving  [NUM_QUEUES][NUM_KINDS];
  logic            [NUM_QUEUES-1:0] storm_1;
  logic            [NUM_QUEUES-1:0] storm_2;
  logic                             storm_pop;

  always_comb begin
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      for (int unsigned k = 0; k < NUM_KINDS; k++) arriving[q][k] = 0;
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      queue_t q;
      q = {PORT_W'(p), dec_class};
      if (dec_valid && dec_kept[p]) begin
        arriving[q][0] += 1;
        arriving[q][1] += 64'(dec_len);
        arriving[q][2] += 64'(dec_ce);
      end
      if (dec_valid && dec_dropped[p]) begin
        arriving[q][3] += 64'(dec_len);
        if (dec_cause == DROP_THRESHOLD) arriving[q][4] += 1;
        else if (dec_cause == DROP_LOSSLESS) arriving[q][5] += 1;
        else arriving[q][6] += 1;
      end
      q = {PORT_W'(p), fail_class};
      if (fail_valid && fail_ports[p]) begin
        arriving[q][3] += 64'(fail_len);
        arriving[q][6] += 1;
      end
    end
    if (done_valid && (done_tier == TIER_AGE || (done_tier == TIER_MAINT && storm_pop))) begin
      arriving[done_queue][3] += 64'(done_len);
      arriving[done_queue][6] += 1;
    end
  end

  // Pending events per queue since its last fold, and the counters those folds should write
  longint unsigned                         staged         [NUM_QUEUES] [NUM_KINDS];
  longint unsigned                         pending        [NUM_QUEUES] [NUM_KINDS];
  longint unsigned                         total          [NUM_QUEUES] [NUM_KINDS];
  logic            [NUM_KINDS*COUNT_W-1:0] expected_row   [         2];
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
      storm_1 <= '0;
      storm_2 <= '0;
      storm_pop <= 1'b0;
      expected_valid <= '0;
      overflow <= 1'b0;
    end else begin
      overflow <= 1'b0;
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        for (int unsigned k = 0; k < NUM_KINDS; k++) begin
          longint unsigned held;
          held = pending[q][k] + staged[q][k];
          if (held > limit_of(k)) overflow <= 1'b1;
          if (fold_queue == queue_t'(q)) begin
            pending[q][k] <= 0;
            total[q][k] <= (total[q][k] + held) & ((64'd1 << COUNT_W) - 1);
            expected_row[0][k*COUNT_W+:COUNT_W] <= COUNT_W'(total[q][k] + held);
          end else begin
            pending[q][k] <= held;
          end
          staged[q][k] <= arriving[q][k];
        end
      end
      expected_row[1] <= expected_row[0];
      expected_valid <= {expected_valid[0], 1'b1};
      storm_pop <= pop_valid && pop_tier == TIER_MAINT && storm_2[pop_queue];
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
  assert property (wr_en |-> wr_addr == $past(fold_queue, 2));

endmodule
