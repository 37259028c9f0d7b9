// Configuration and status registers (placeholder: ports only)
module ltm_csr
  import ltm_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             psel,
    input  logic                             penable,
    input  logic                             pwrite,
    input  logic          [  APB_ADDR_W-1:0] paddr,
    input  logic          [  APB_DATA_W-1:0] pwdata,
    input  logic          [APB_DATA_W/8-1:0] pstrb,
    input  logic          [             2:0] pprot,
    output logic          [  APB_DATA_W-1:0] prdata,
    output logic                             pready,
    output logic                             pslverr,
    output logic                             irq,
           ltm_cfg_if.csr                    cfg
);
  assign prdata = '0;
  assign pready = 1'b1;
  assign pslverr = 1'b0;
  assign irq = 1'b0;
  assign cfg.mode = MODE_2X100G;
  assign cfg.port_enable = '0;
  assign cfg.credit_depth = '{default: '0};
  assign cfg.dwrr_weight = '{default: '0};
  assign cfg.dwrr_quantum = QUANTUM_W'(MIN_QUANTUM);
  assign cfg.flush_valid = 1'b0;
  assign cfg.flush_queue = '0;
  assign cfg.stat_queue = '0;
  assign cfg.stat_group = '0;
endmodule
