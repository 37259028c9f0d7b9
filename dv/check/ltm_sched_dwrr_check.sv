// Checker bound into ltm_sched_dwrr
module ltm_sched_dwrr_check
  import ltm_pkg::*;
#(
    parameter  int unsigned PORTS     = NUM_PORTS,
    parameter  int unsigned DEFICIT_W = QUANTUM_W + 3,
    localparam int unsigned QUEUES    = PORTS * NUM_CLASSES
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [   QUEUES-1:0] empty,
    input logic [   QUEUES-1:0] grant,
    input logic [   QUEUES-1:0] credit,
    input logic [   QUEUES-1:0] eligible,
    input logic [    PORTS-1:0] settle,
    input logic [DEFICIT_W-1:0] deficit [QUEUES]
);
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [QUEUES-1:0] eligible_last;
  logic [QUEUES-1:0] empty_last;

  always_ff @(posedge clk) begin
    eligible_last <= eligible;
    empty_last    <= empty;
  end

  // A quantum only goes to a queue without credit, so a deficit never exceeds one quantum
  a_grant_without_credit :
  assert property ((grant & credit) == '0);
  a_grant_eligible :
  assert property ((grant & ~eligible_last) == '0);

  // An empty queue keeps no credit
  a_empty_no_credit :
  assert property ((empty_last & credit) == '0);

  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    // Deficit far from the wrap in both directions
    a_deficit_range :
    assert property (deficit[q][DEFICIT_W-1] == deficit[q][DEFICIT_W-2]);
    a_credit_flag :
    assert property (credit[q] == (!deficit[q][DEFICIT_W-1] && deficit[q] != '0));
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    // One step per port until its grant has landed
    a_settle_no_grant :
    assert property (settle[p] |=> grant[p*NUM_CLASSES+:NUM_CLASSES] == '0);
  end
endmodule

