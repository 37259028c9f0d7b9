// DWRR deficits and sub-rounds of the egress scheduler.
// Each port's round is split into 128 sub-rounds, and a queue of weight w takes
// part in the w sub-rounds whose bit-reversed index is below w. When no eligible
// queue of a port has credit left, the port moves on to the next sub-round and
// every eligible queue taking part in it gets one quantum.
module ltm_sched_dwrr
  import ltm_pkg::*;
#(
    parameter  int unsigned PORTS     = NUM_PORTS,
    localparam int unsigned QUEUES    = PORTS * NUM_CLASSES,
    localparam int unsigned DEFICIT_W = QUANTUM_W + 3
) (
    input  logic                 clk,
    input  logic                 rst_n,
    // Queue has a packet to pick, is not paused or draining, and its port is up
    input  logic [   QUEUES-1:0] eligible,
    // Queue has no packet left to pop
    input  logic [   QUEUES-1:0] empty,
    input  logic [ WEIGHT_W-1:0] weight    [QUEUES],
    input  logic [QUANTUM_W-1:0] quantum,
    // Length of a DWRR pick, returned by its pop, one-hot by queue
    input  logic [   QUEUES-1:0] charge_hit,
    input  logic [    LEN_W-1:0] charge_len,
    // Deficit above zero
    output logic [   QUEUES-1:0] credit
);

  function automatic logic [WEIGHT_W-1:0] bit_reverse(input logic [WEIGHT_W-1:0] value);
    logic [WEIGHT_W-1:0] result;
    for (int unsigned i = 0; i < WEIGHT_W; i++) begin
      result[i] = value[WEIGHT_W-1-i];
    end
    return result;
  endfunction

  logic [DEFICIT_W-1:0] deficit      [QUEUES];
  logic [ WEIGHT_W-1:0] subround     [ PORTS];
  logic [    PORTS-1:0] settle;
  logic [   QUEUES-1:0] grant;
  logic [   QUEUES-1:0] grant_next;
  logic [    PORTS-1:0] advance;
  logic [ WEIGHT_W-1:0] next_subround[ PORTS];

  // Sub-round step per port
  // A grant lands one cycle after the step, so a port that has just stepped waits
  // one cycle for the new deficits before it may step again.
  always_comb begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      logic [NUM_CLASSES-1:0] port_eligible;
      logic [NUM_CLASSES-1:0] port_credit;
      logic [WEIGHT_W-1:0] heavy;
      logic [WEIGHT_W-1:0] stride_mask;

      port_eligible = eligible[p*NUM_CLASSES+:NUM_CLASSES];
      port_credit = credit[p*NUM_CLASSES+:NUM_CLASSES];
      advance[p] = !settle[p] && port_eligible != '0 && (port_eligible & port_credit) == '0;

      // Largest eligible weight, as bits heavy[j] = weight >= 2**j
      // With the largest weight below 2**(k+1), every sub-round any eligible queue
      // takes part in is a multiple of 2**(6-k), so the step skips the rest.
      heavy = '0;
      for (int unsigned j = 1; j < WEIGHT_W; j++) begin
        logic [WEIGHT_W-1:0] field_min;
        field_min = WEIGHT_W'((32'd1 << j) - 32'd1);
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          if (port_eligible[c] && weight[p*NUM_CLASSES+c] >= field_min) begin
            heavy[j] = 1'b1;
          end
        end
      end
      stride_mask = '0;
      for (int unsigned i = 0; i < WEIGHT_W - 1; i++) begin
        stride_mask[i] = !heavy[WEIGHT_W-1-i];
      end
      next_subround[p] = (subround[p] | stride_mask) + 1'b1;

      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        grant_next[p*NUM_CLASSES+c] = advance[p] && port_eligible[c] &&
            bit_reverse(next_subround[p]) <= weight[p*NUM_CLASSES+c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned p = 0; p < PORTS; p++) begin
        subround[p] <= '0;
      end
      settle <= '0;
      grant  <= '0;
    end else begin
      for (int unsigned p = 0; p < PORTS; p++) begin
        if (advance[p]) begin
          subround[p] <= next_subround[p];
        end
      end
      settle <= advance;
      grant  <= grant_next;
    end
  end

  // Deficits: quantum in, returned length out
  // An empty queue keeps its debt but drops any credit left. The credit flag is
  // kept in a register of its own to keep the zero test off the step path. It is the
  // sign of the sum less one, taken from a sum of its own, so no zero test follows
  // the carry chain.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned q = 0; q < QUEUES; q++) begin
        deficit[q] <= '0;
      end
      credit <= '0;
    end else begin
      for (int unsigned q = 0; q < QUEUES; q++) begin
        logic [DEFICIT_W-1:0] gain;
        logic [DEFICIT_W-1:0] cost;
        logic [DEFICIT_W-1:0] sum;
        logic [DEFICIT_W-1:0] sum_less_one;

        gain = grant[q] ? DEFICIT_W'(quantum) : '0;
        cost = charge_hit[q] ? DEFICIT_W'(charge_len) : '0;
        sum = deficit[q] + gain - cost;
        sum_less_one = deficit[q] + gain - cost - 1'b1;
        deficit[q] <= (empty[q] && !sum[DEFICIT_W-1]) ? '0 : sum;
        credit[q]  <= !empty[q] && !sum_less_one[DEFICIT_W-1];
      end
    end
  end

endmodule
