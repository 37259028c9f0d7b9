// Dequeue engine (placeholder: ports only)
module ltm_dequeue
  import ltm_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    output logic                   [NUM_PORTS-1:0] egr_valid,
    output cell_t                                  egr_cell,
    output logic                                   egr_sop,
    output logic                                   egr_eop,
    output logic                   [    LEN_W-1:0] egr_len,
    output logic                   [  CLASS_W-1:0] egr_tc,
    output logic                                   egr_ce,
    output tag_t                                   egr_tag,
           ltm_slot_if.deq                         slot,
           ltm_queue_if.deq                        queue,
           ltm_cell_link_if.walker                 cell_link,
           ltm_release_if.src                      maint_rel,
           ltm_chain_if.sink                       chain,
           ltm_egress_if.deq                       egress,
           ltm_port_if.deq                         port,
           ltm_cfg_if.deq                          cfg
);
  assign egr_valid = '0;
  assign egr_cell = '0;
  assign egr_sop = 1'b0;
  assign egr_eop = 1'b0;
  assign egr_len = '0;
  assign egr_tc = '0;
  assign egr_ce = 1'b0;
  assign egr_tag = '0;
  assign slot.emit_valid = 1'b0;
  assign slot.emit_port = '0;
  assign cell_link.rd_valid = 1'b0;
  assign cell_link.rd_cell = '0;
  assign maint_rel.valid = 1'b0;
  assign maint_rel.ptr = '0;
  assign maint_rel.tag = '0;
  assign maint_rel.charged = 1'b0;
  assign chain.ready = 1'b1;
  assign egress.committed = '{default: '0};
  assign egress.drain = '0;
  assign port.deq_idle = '1;
  assign cfg.flush_done = '1;
endmodule
