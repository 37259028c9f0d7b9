// Checker bound into every ltm_fifo
module ltm_fifo_check #(
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic               pop,
    input logic               empty,
    input logic               full,
    input logic [COUNT_W-1:0] count
);
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_no_overflow :
  assert property (push |-> !full);
  a_no_underflow :
  assert property (pop |-> !empty);
  a_count_range :
  assert property (count <= COUNT_W'(DEPTH));
  a_count_step :
  assert property (##1 $past(
      rst_n
  ) |-> count == $past(
      count
  ) + COUNT_W'($past(
      push
  )) - COUNT_W'($past(
      pop
  )));
endmodule
