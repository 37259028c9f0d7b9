// Checker bound into ltm_queue_link: pop and append rules, table limits and
// the packet link RAM's one-port-per-word rule
module ltm_queue_link_check
  import ltm_pkg::*;
#(
    parameter int unsigned COUNT_W = 15
) (
    input logic clk,
    input logic rst_n,

    // Admitted beats
    input logic   link_valid,
    input cell_t  link_cell,
    input cell_t  link_next,
    input logic   link_app_valid,
    input queue_t link_app_queue,
    input node_t  link_app_node,
    input desc_t  link_app_desc,

    // Pops, answers and append reports
    input logic                    pop_valid,
    input queue_t                  pop_queue,
    input tier_e                   pop_tier,
    input logic                    done_valid,
    input queue_t                  done_queue,
    input node_t                   done_node,
    input desc_t                   done_desc,
    input tier_e                   done_tier,
    input logic                    app_valid,
    input queue_t                  app_queue,
    input logic   [NUM_QUEUES-1:0] empty,

    // Cell-link reads
    input logic  rd_valid,
    input cell_t rd_cell,

    // Queue table and packet link RAM
    input logic   [COUNT_W-1:0] count      [NUM_QUEUES],
    input logic                 read_valid,
    input node_t                read_node,
    input logic                 write_valid,
    input node_t                write_node,
    input logic                 fill_valid,
    input queue_t               fill_queue
);

  typedef logic [COUNT_W-1:0] count_t;

  logic [NUM_QUEUES-1:0] refill_pending;
  logic                  count_over;
  logic                  pop_ge3;
  logic                  pop_meets_fill;

  // Refills in flight, from the pop that needs one to the cycle it lands
  assign pop_ge3 = pop_valid && (count[pop_queue] >= count_t'(3));

  assign pop_meets_fill = fill_valid && fill_queue == pop_queue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refill_pending <= '0;
    end else begin
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        if (pop_ge3 && pop_queue == queue_t'(q)) begin
          refill_pending[q] <= 1'b1;
        end else if (fill_valid && fill_queue == queue_t'(q)) begin
          refill_pending[q] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    count_over = 1'b0;
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      if (count[q] > count_t'(NUM_NODES)) begin
        count_over = 1'b1;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Inputs
  a_controls_known :
  assert property (!$isunknown({link_valid, link_app_valid, pop_valid, rd_valid}));
  a_link_known :
  assert property (link_valid |-> !$isunknown({link_cell, link_next}));
  a_app_known :
  assert property (link_app_valid |-> !$isunknown({link_app_queue, link_app_node, link_app_desc}));
  a_app_node_range :
  assert property (link_app_valid |-> link_app_node < node_t'(NUM_NODES));
  a_pop_known :
  assert property (pop_valid |-> !$isunknown({pop_queue, pop_tier}));
  a_rd_known :
  assert property (rd_valid |-> !$isunknown(rd_cell));

  // Pops come only for a queue holding a packet, at least two cycles apart
  a_pop_not_empty :
  assert property (pop_valid |-> !empty[pop_queue]);
  a_pop_spacing :
  assert property (pop_valid |=> !(pop_valid && pop_queue == $past(pop_queue)));

  // Answers one cycle after the pop, reports one cycle after the append
  a_done_follows_pop :
  assert property (pop_valid |=> done_valid);
  a_done_queue :
  assert property (pop_valid |=> done_queue == $past(pop_queue));
  a_done_tier :
  assert property (pop_valid |=> done_tier == $past(pop_tier));
  a_no_done_without_pop :
  assert property (!pop_valid |=> !done_valid);
  a_done_known :
  assert property (done_valid |-> !$isunknown({done_node, done_desc}));
  a_app_report :
  assert property (link_app_valid |=> app_valid);
  a_report_queue :
  assert property (link_app_valid |=> app_queue == $past(link_app_queue));
  a_no_report_without_app :
  assert property (!link_app_valid |=> !app_valid);

  // Table limits and refill timing
  a_count_limit :
  assert property (!count_over);
  a_refill_in_time :
  assert property (pop_valid && refill_pending[pop_queue] |-> pop_meets_fill);
  a_fill_expected :
  assert property (fill_valid |-> refill_pending[fill_queue] && count[fill_queue] >= count_t'(2));

  // The packet link RAM never sees a read and a write of one word together
  a_packet_link_ports :
  assert property (!(read_valid && write_valid && read_node == write_node));

endmodule
