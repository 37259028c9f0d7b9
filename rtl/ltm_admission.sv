// Admission and accounting (placeholder: ports only)
module ltm_admission
  import ltm_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                enq_valid,
    output logic                                enq_ready,
    input  cell_t                               enq_cell,
    input  logic                                enq_sop,
    input  logic                                enq_eop,
    input  logic                [    LEN_W-1:0] enq_len,
    input  port_t                               enq_src_port,
    input  logic                [    PRI_W-1:0] enq_pri,
    input  logic                [  CLASS_W-1:0] enq_tc,
    input  logic                [NUM_PORTS-1:0] enq_port_mask,
    input  logic                                enq_ect,
    input  logic                                enq_discard,
           ltm_link_if.src                      link,
           ltm_release_if.src                   drop_rel,
           ltm_chain_if.src                     chain,
           ltm_discharge_if.adm                 discharge,
           ltm_queue_if.adm                     queue,
           ltm_port_if.adm                      port,
           ltm_cfg_if.adm                       cfg
);
  assign enq_ready = 1'b0;
  assign link.link_valid = 1'b0;
  assign link.link_cell = '0;
  assign link.link_next = '0;
  assign link.app_valid = 1'b0;
  assign link.app_queue = '0;
  assign link.app_node = '0;
  assign link.app_desc = '0;
  assign drop_rel.valid = 1'b0;
  assign drop_rel.ptr = '0;
  assign drop_rel.tag = '0;
  assign drop_rel.charged = 1'b0;
  assign chain.valid = 1'b0;
  assign chain.head = '0;
  assign chain.cells = '0;
  assign chain.tag = '0;
  assign port.adm_idle = '1;
  assign cfg.adm_event = '0;
  assign cfg.stat_q_resv = '0;
  assign cfg.stat_q_shared = '0;
  assign cfg.stat_g_resv = '0;
  assign cfg.stat_g_shared = '0;
  assign cfg.stat_g_headroom = '0;
endmodule
