// Port calendar and egress credits (placeholder: ports only)
module ltm_port_calendar
  import ltm_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic           [NUM_PORTS-1:0] egr_credit,
          ltm_slot_if.cal                 slot,
          ltm_port_if.cal                 port,
          ltm_cfg_if.cal                  cfg
);
  assign slot.slot_valid = 1'b0;
  assign slot.slot_port = '0;
  assign slot.credit_ok = '0;
  assign port.up = '0;
  assign cfg.drained = '1;
  assign cfg.credit_over = '0;
  assign cfg.credit_early = '0;
endmodule
