// PFC generator, not built yet: no pause is requested
module ltm_pfc_gen
  import ltm_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    output logic           [NUM_PORTS*NUM_PRIS-1:0] pfc_xoff,
    output logic           [         NUM_PORTS-1:0] pfc_send,
    output logic           [NUM_PORTS*QUANTA_W-1:0] pfc_quanta,
           ltm_pfc_if.pfc                           pfc,
           ltm_thresh_if.pfc                        thresh,
           ltm_cfg_if.pfc                           cfg
);

  assign pfc_xoff = '0;
  assign pfc_send = '0;
  assign pfc_quanta = '0;
  assign pfc.scan_group = '0;
  assign cfg.pfc_xoff = '0;

endmodule
