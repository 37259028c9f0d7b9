// Checker bound into ltm_release_count
module ltm_release_count_check
  import ltm_pkg::*;
#(
    localparam int unsigned REL_PORTS = 2
) (
    input logic                clk,
    input logic                rst_n,
    input logic                swept,
    input logic [   REL_PORTS-1:0] in_valid,
    input logic [   REL_PORTS-1:0] in_counted,
    input logic                update_read,
    input logic [RCOUNT_W-1:0] old_count,
    input logic [RCOUNT_W-1:0] update_limit
);

  a_one_counted :
  assert property (@(posedge clk) disable iff (!rst_n) !(&(in_valid & in_counted)));
  a_quiet_until_swept :
  assert property (@(posedge clk) disable iff (!rst_n) !swept |-> in_valid == '0);
  a_swept_held :
  assert property (@(posedge clk) disable iff (!rst_n) swept |=> swept);

  // A count read while its entry is being written comes back undefined,
  // so an unknown count here means a missed forward
  a_count_known :
  assert property (@(posedge clk) disable iff (!rst_n) update_read |-> !$isunknown(old_count));

  // A count never passes R-1 while every replica carries the same R
  a_count_below_limit :
  assert property (@(posedge clk) disable iff (!rst_n) update_read |-> old_count <= update_limit);

endmodule
