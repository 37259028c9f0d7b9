// Valid/ready rules: valid held and data stable until accepted
module ltm_handshake_check #(
    parameter int unsigned WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] data
);
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_valid_held :
  assert property (valid && !ready |=> valid);
  a_data_stable :
  assert property (valid && !ready |=> $stable(data));
  a_valid_known :
  assert property (!$isunknown(valid));
  a_data_known :
  assert property (valid |-> !$isunknown(data));
endmodule
