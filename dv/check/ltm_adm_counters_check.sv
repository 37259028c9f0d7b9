// Admission counters: no decrement beyond its count, no count beyond the buffer, exact pool
// use, watermarks never below the count
module ltm_adm_counters_check
  import ltm_pkg::*;
  import ltm_adm_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                                commit,
    input logic   [    LANES-1:0]               reverse_valid,
    input logic   [    LANES-1:0][NUM_PORTS-1:0] reverse_ports,
    input logic   [    LANES-1:0][  CLASS_W-1:0] reverse_class,
    input group_t [    LANES-1:0]               reverse_group,
    input cells_t [    LANES-1:0]               reverse_cells,
    input cells_t [    LANES-1:0]               reverse_resv,
    input cells_t [    LANES-1:0]               reverse_over,
    input logic   [   HALVES-1:0]               pop_valid,
    input queue_t [   HALVES-1:0]               pop_queue,
    input cells_t [   HALVES-1:0]               pop_cells,
    input logic   [2*LANES-1:0]                 lane_valid,
    input group_t [2*LANES-1:0]                 lane_group,
    input logic   [2*LANES-1:0]                 lane_resv,
    input occ_t                     q_resv       [NUM_QUEUES],
    input occ_t                     q_shared     [NUM_QUEUES],
    input occ_t                     g_resv       [NUM_GROUPS],
    input occ_t                     g_shared     [NUM_GROUPS],
    input occ_t                     g_headroom   [NUM_GROUPS],
    input use_t                     egress_total,
    input logic [PKT_CELLS_W+3:0]   egress_pending,
    input occ_t                     egress_use,
    input occ_t                     ingress_use,
    input occ_t                     q_mark       [NUM_QUEUES],
    input occ_t                     g_mark       [NUM_GROUPS]
);
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [LANES-1:0] reverse_on;
  int   queue_sub   [NUM_QUEUES];
  int   group_resv  [NUM_GROUPS];
  int   group_over  [NUM_GROUPS];
  logic queue_short;
  logic group_short;
  logic over_size;

  assign reverse_on = commit ? reverse_valid : '0;

  // Subtractions of this cycle per entry, summed over every source
  always_comb begin
    for (int unsigned q = 0; q < NUM_QUEUES; q++) queue_sub[q] = 0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      group_resv[g] = 0;
      group_over[g] = 0;
    end
    for (int unsigned k = 0; k < LANES; k++) begin
      if (reverse_on[k]) begin
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          if (reverse_ports[k][p]) begin
            queue_sub[{port_t'(p), reverse_class[k]}] += int'(reverse_cells[k]);
          end
        end
        group_resv[reverse_group[k]] += int'(reverse_resv[k]);
        group_over[reverse_group[k]] += int'(reverse_over[k]);
      end
    end
    for (int unsigned h = 0; h < HALVES; h++) begin
      if (pop_valid[h]) queue_sub[pop_queue[h]] += int'(pop_cells[h]);
    end
    for (int unsigned l = 0; l < 2 * LANES; l++) begin
      if (lane_valid[l] && lane_resv[l]) group_resv[lane_group[l]] += 1;
      if (lane_valid[l] && !lane_resv[l]) group_over[lane_group[l]] += 1;
    end
  end

  always_comb begin
    queue_short = 1'b0;
    group_short = 1'b0;
    over_size   = 1'b0;
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      if (queue_sub[q] > int'(q_resv[q]) + int'(q_shared[q])) queue_short = 1'b1;
      if (int'(q_resv[q]) + int'(q_shared[q]) > int'(NUM_CELLS)) over_size = 1'b1;
    end
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      if (group_resv[g] > int'(g_resv[g])) group_short = 1'b1;
      if (group_over[g] > int'(g_headroom[g]) + int'(g_shared[g])) group_short = 1'b1;
      if (int'(g_resv[g]) + int'(g_shared[g]) + int'(g_headroom[g]) > int'(NUM_CELLS))
        over_size = 1'b1;
    end
  end

  a_queue_no_underflow :
  assert property (!queue_short);

  a_group_no_underflow :
  assert property (!group_short);

  a_within_buffer :
  assert property (!over_size);

  // Pool use is the sum of the shared counts
  int queue_shared_sum;
  int group_shared_sum;

  always_comb begin
    queue_shared_sum = 0;
    group_shared_sum = 0;
    for (int unsigned q = 0; q < NUM_QUEUES; q++) queue_shared_sum += int'(q_shared[q]);
    for (int unsigned g = 0; g < NUM_GROUPS; g++) group_shared_sum += int'(g_shared[g]);
  end

  // In the two-lane build the last cycle's departures are still pending in the pool's use
  int egress_sum;

  assign egress_sum = queue_shared_sum + int'(egress_pending);

  a_egress_use_sum :
  assert property (int'(egress_total) == egress_sum);

  a_egress_use_saturated :
  assert property (int'(egress_use) == ((egress_sum > int'({OCC_W{1'b1}})) ?
                                         int'({OCC_W{1'b1}}) : egress_sum));

  a_ingress_use_sum :
  assert property (int'(ingress_use) == group_shared_sum);

  // A watermark is never below the count of its own cycle
  logic mark_low;

  always_comb begin
    mark_low = 1'b0;
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      if (int'(q_mark[q]) < int'(q_resv[q]) + int'(q_shared[q])) mark_low = 1'b1;
    end
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      if (int'(g_mark[g]) < int'(g_resv[g]) + int'(g_shared[g]) + int'(g_headroom[g])) begin
        mark_low = 1'b1;
      end
    end
  end

  a_mark_covers_count :
  assert property (!mark_low);

endmodule
