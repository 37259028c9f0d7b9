// Checker bound into ltm_queue_link: pop and append rules, table limits, stamps,
// the pop merge and the link RAMs' one-port-per-word rule
module ltm_queue_link_check
  import ltm_pkg::*;
#(
    parameter int unsigned HALF    = 0,
    parameter int unsigned COUNT_W = 15,
    parameter int unsigned LOCAL_W = 6,
    parameter int unsigned STAMP_W = 1
) (
    input logic clk,
    input logic rst_n,

    // Admitted beats of every lane, and the appends of this half among them
    input logic   [LANES-1:0] link_valid,
    input cell_t  [LANES-1:0] link_cell,
    input cell_t  [LANES-1:0] link_next,
    input logic   [LANES-1:0] link_app_valid,
    input queue_t [LANES-1:0] link_app_queue,
    input node_t  [LANES-1:0] link_app_node,
    input desc_t  [LANES-1:0] link_app_desc,

    // Pops, answers and append reports
    input logic                    pop_valid,
    input queue_t                  pop_queue,
    input tier_e                   pop_tier,
    input lane_t                   pop_lane,
    input logic                    done_valid,
    input queue_t                  done_queue,
    input node_t                   done_node,
    input desc_t                   done_desc,
    input tier_e                   done_tier,
    input lane_t                   done_lane,
    input logic   [     LANES-1:0] app_valid,
    input queue_t [     LANES-1:0] app_queue,
    input logic   [NUM_QUEUES-1:0] empty,

    // Cell-link reads
    input logic  rd_valid,
    input cell_t rd_cell,
    input lane_t rd_lane,

    // Sub-queue tables, staged appends and packet link RAMs, per lane
    // Stamps exist in the two-lane build only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic  [STAMP_W-1:0] app_stamp   [LANES],
    input logic  [STAMP_W-1:0] head_stamp  [LANES][HALF_QUEUES],
    input logic  [STAMP_W-1:0] second_stamp[LANES][HALF_QUEUES],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic  [COUNT_W-1:0] count       [LANES][HALF_QUEUES],
    input logic  [  LANES-1:0] read_valid,
    input node_t               read_node   [LANES],
    input logic  [  LANES-1:0] write_valid,
    input node_t               write_node  [LANES],
    input logic  [  LANES-1:0] fill_valid,
    input logic  [LOCAL_W-1:0] fill_queue  [LANES]
);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [LOCAL_W-1:0] local_t;
  typedef logic [STAMP_W-1:0] stamp_t;

  function automatic local_t local_of(input queue_t queue_id);
    if (HALVES > 1) begin
      return local_t'({queue_id[QUEUE_W-1:CLASS_W+1], queue_id[CLASS_W-1:0]});
    end
    return local_t'(queue_id);
  endfunction

  function automatic logic older(input stamp_t a, input stamp_t b);
    stamp_t difference;
    difference = a - b;
    return difference[STAMP_W-1];
  endfunction

  local_t pop_local;
  logic [LANES-1:0][HALF_QUEUES-1:0] refill_pending;
  logic count_over;

  assign pop_local = local_of(pop_queue);

  // Refills in flight per sub-queue, from the pop that needs one to the cycle it lands
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refill_pending <= '0;
    end else begin
      for (int unsigned l = 0; l < LANES; l++) begin
        for (int unsigned q = 0; q < HALF_QUEUES; q++) begin
          if (pop_valid && pop_lane == lane_t'(l) && pop_local == local_t'(q)
              && count[l][q] >= count_t'(3)) begin
            refill_pending[l][q] <= 1'b1;
          end else if (fill_valid[l] && fill_queue[l] == local_t'(q)) begin
            refill_pending[l][q] <= 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    count_over = 1'b0;
    for (int unsigned l = 0; l < LANES; l++) begin
      for (int unsigned q = 0; q < HALF_QUEUES; q++) begin
        if (count[l][q] > count_t'(NUM_NODES)) begin
          count_over = 1'b1;
        end
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Inputs
  a_controls_known :
  assert property (!$isunknown({link_valid, link_app_valid, pop_valid, rd_valid}));
  a_pop_known :
  assert property (pop_valid |-> !$isunknown({pop_queue, pop_tier}));
  a_pop_in_half :
  assert property (pop_valid |-> HALVES == 1 || half_of_queue(pop_queue) == half_t'(HALF));
  a_rd_known :
  assert property (rd_valid |-> !$isunknown(rd_cell) && (LANES == 1 || !$isunknown(rd_lane)));

  for (genvar l = 0; l < LANES; l++) begin : g_input
    a_link_known :
    assert property (link_valid[l] |-> !$isunknown({link_cell[l], link_next[l]}));
    a_app_known :
    assert property (link_app_valid[l] |-> !$isunknown(
        {link_app_queue[l], link_app_node[l], link_app_desc[l]}
    ));
    a_app_node_range :
    assert property (link_app_valid[l] |-> link_app_node[l] < node_t'(NUM_NODES));

    // Reports one cycle after the append
    a_app_report :
    assert property (link_app_valid[l] |=> app_valid[l]);
    a_report_queue :
    assert property (link_app_valid[l] |=> app_queue[l] == $past(link_app_queue[l]));
    a_no_report_without_app :
    assert property (!link_app_valid[l] |=> !app_valid[l]);
  end

  // Pops come only for a queue holding a packet, at least two cycles apart
  a_pop_not_empty :
  assert property (pop_valid |-> !empty[pop_queue]);
  a_pop_spacing :
  assert property (pop_valid |=> !(pop_valid && pop_queue == $past(pop_queue)));

  // Answers one cycle after the pop, from the lane the merge picked
  a_done_follows_pop :
  assert property (pop_valid |=> done_valid);
  a_done_queue :
  assert property (pop_valid |=> done_queue == $past(pop_queue));
  a_done_tier :
  assert property (pop_valid |=> done_tier == $past(pop_tier));
  a_done_lane :
  assert property (pop_valid |=> done_lane == $past(pop_lane));
  a_no_done_without_pop :
  assert property (!pop_valid |=> !done_valid);
  a_done_known :
  assert property (done_valid |-> !$isunknown({done_node, done_desc, done_lane}));

  // Table limits and refill timing, per sub-queue
  a_count_limit :
  assert property (!count_over);

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    a_refill_in_time :
    assert property (pop_valid && pop_lane == lane_t'(l) && refill_pending[l][pop_local]
        |-> fill_valid[l] && fill_queue[l] == pop_local);
    a_fill_expected :
    assert property (fill_valid[l] |->
        refill_pending[l][fill_queue[l]] && count[l][fill_queue[l]] >= count_t'(2));

    // Every packet link RAM takes one write and one read per cycle, never of one word
    a_packet_link_ports :
    assert property (!(read_valid[l] && write_valid[l] && read_node[l] == write_node[l]));
  end

  // One pop per cycle, so one packet link read in the half
  a_one_refill_read :
  assert property ($onehot0(read_valid));

  if (LANES > 1) begin : g_stamps
    stamp_t expect_stamp[HALF_QUEUES];
    logic   same_queue;

    assign same_queue = app_valid[0] && app_valid[1] && app_queue[0] == app_queue[1];

    // Stamps of the staged appends, counted per queue in append order
    always_ff @(posedge clk) begin
      for (int unsigned q = 0; q < HALF_QUEUES; q++) begin
        if (!rst_n) begin
          expect_stamp[q] <= '0;
        end else begin
          expect_stamp[q] <= expect_stamp[q] +
              stamp_t'(app_valid[0] && local_of(app_queue[0]) == local_t'(q)) +
              stamp_t'(app_valid[1] && local_of(app_queue[1]) == local_t'(q));
        end
      end
    end

    a_stamp_lane0 :
    assert property (app_valid[0] |-> app_stamp[0] == expect_stamp[local_of(app_queue[0])]);
    a_stamp_lane1 :
    assert property (app_valid[1] |-> app_stamp[1] == expect_stamp[local_of(
        app_queue[1]
    )] + stamp_t'(same_queue));

    // Each sub-queue holds its packets in stamp order
    for (genvar l = 0; l < LANES; l++) begin : g_order
      for (genvar q = 0; q < HALF_QUEUES; q++) begin : g_queue
        a_head_before_second :
        assert property (count[l][q] >= count_t'(2) && !refill_pending[l][q] |-> older(
            head_stamp[l][q], second_stamp[l][q]
        ));
        a_head_before_staged :
        assert property (app_valid[l] && local_of(
            app_queue[l]
        ) == local_t'(q) && count[l][q] != '0 |-> older(
            head_stamp[l][q], app_stamp[l]
        ));
      end
    end

    // The merge takes the oldest head of the queue, staged appends included
    logic   [1:0] candidate;
    stamp_t       candidate_stamp[2];

    for (genvar l = 0; l < 2; l++) begin : g_candidate
      assign candidate[l] = count[l][pop_local] != '0 || (app_valid[l] && local_of(
          app_queue[l]
      ) == pop_local);
      assign candidate_stamp[l] = count[l][pop_local] != '0 ? head_stamp[l][pop_local]
          : app_stamp[l];
    end

    a_merge_has_packet :
    assert property (pop_valid |-> candidate[pop_lane]);
    a_merge_older :
    assert property (pop_valid && candidate[!pop_lane] |-> older(
        candidate_stamp[pop_lane], candidate_stamp[!pop_lane]
    ));
  end else begin : g_one_lane
    a_one_lane :
    assert property (pop_valid |-> pop_lane == '0);
  end

endmodule
