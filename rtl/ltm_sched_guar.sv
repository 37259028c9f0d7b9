// Guarantee credits of the egress scheduler.
// Every port counts down its own round period and restarts it on a load. At the start
// of a period each queue of the port gets GUAR_BYTES plus its overdraft, so unused
// guarantee is dropped and debt is kept. Lengths of guaranteed picks are charged in the
// cycle after their pop answers.
module ltm_sched_guar
  import ltm_pkg::*;
#(
    parameter  int unsigned PORTS     = NUM_PORTS,
    localparam int unsigned QUEUES    = PORTS * NUM_CLASSES,
    localparam int unsigned BALANCE_W = GUAR_W + 2
) (
    input  logic                clk,
    input  logic                rst_n,
    // Restart every port's period
    input  logic                load,
    input  logic [  GUAR_W-1:0] guar_bytes [QUEUES],
    input  logic [PERIOD_W-1:0] guar_period[ PORTS],
    // Returned length of a guaranteed pick, one-hot by queue
    input  logic [  QUEUES-1:0] charge_hit,
    input  logic [   LEN_W-1:0] charge_len,
    // Credit above zero
    output logic [  QUEUES-1:0] guar_ok
);

  logic [BALANCE_W-1:0] credit       [QUEUES];
  logic [ PERIOD_W-1:0] remaining    [ PORTS];
  logic [    PORTS-1:0] period_start;

  // Round period per port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned p = 0; p < PORTS; p++) begin
        remaining[p] <= '0;
      end
      period_start <= '0;
    end else begin
      for (int unsigned p = 0; p < PORTS; p++) begin
        if (load || remaining[p] == '0) begin
          remaining[p] <= guar_period[p] - 1'b1;
          period_start[p] <= 1'b1;
        end else begin
          remaining[p] <= remaining[p] - 1'b1;
          period_start[p] <= 1'b0;
        end
      end
    end
  end

  // Credits: guarantee plus overdraft at a period start, returned length out
  // The flag is the sign of the sum less one, taken from a sum of its own, so no
  // zero test follows the carry chain.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned q = 0; q < QUEUES; q++) begin
        credit[q] <= '0;
      end
      guar_ok <= '0;
    end else begin
      for (int unsigned q = 0; q < QUEUES; q++) begin
        logic                 start;
        logic [BALANCE_W-1:0] gain;
        logic [BALANCE_W-1:0] kept;
        logic [BALANCE_W-1:0] cost;
        logic [BALANCE_W-1:0] sum;
        logic [BALANCE_W-1:0] sum_less_one;

        start = period_start[q/NUM_CLASSES];
        gain = start ? BALANCE_W'(guar_bytes[q]) : '0;
        kept = (start && !credit[q][BALANCE_W-1]) ? '0 : credit[q];
        cost = charge_hit[q] ? BALANCE_W'(charge_len) : '0;
        sum = gain + kept - cost;
        sum_less_one = gain + kept - cost - 1'b1;
        credit[q]  <= sum;
        guar_ok[q] <= !sum_less_one[BALANCE_W-1];
      end
    end
  end

endmodule
