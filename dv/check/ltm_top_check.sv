// Port rules of the top, on both sides of every handshake
module ltm_top_check
  import ltm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              alloc_valid,
    input logic              alloc_ready,
    input logic [CELL_W-1:0] alloc_cell,

    input logic                 enq_valid,
    input logic                 enq_ready,
    input logic [   CELL_W-1:0] enq_cell,
    input logic                 enq_sop,
    input logic                 enq_eop,
    input logic [    LEN_W-1:0] enq_len,
    input logic [   PORT_W-1:0] enq_src_port,
    input logic [    PRI_W-1:0] enq_pri,
    input logic [  CLASS_W-1:0] enq_tc,
    input logic [NUM_PORTS-1:0] enq_port_mask,
    input logic                 enq_ect,
    input logic                 enq_discard,

    input logic [NUM_PORTS-1:0] egr_valid,
    input logic [   CELL_W-1:0] egr_cell,
    input logic                 egr_sop,
    input logic                 egr_eop,
    input logic [    LEN_W-1:0] egr_len,
    input logic [  CLASS_W-1:0] egr_tc,
    input logic                 egr_ce,
    input logic [    TAG_W-1:0] egr_tag,
    input logic [NUM_PORTS-1:0] egr_credit,

    input logic              rel_valid,
    input logic [CELL_W-1:0] rel_cell,
    input logic [ TAG_W-1:0] rel_tag,

    input logic [NUM_PORTS*NUM_PRIS-1:0] pfc_xoff,
    input logic [         NUM_PORTS-1:0] pfc_send,
    input logic [      NUM_PORTS*16-1:0] pfc_quanta,

    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [  APB_ADDR_W-1:0] paddr,
    input logic [  APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W/8-1:0] pstrb,
    input logic [  APB_DATA_W-1:0] prdata,
    input logic                    pready,
    input logic                    pslverr,

    input logic irq,
    input logic init_done
);
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic apb_access;
  logic apb_done;

  assign apb_access = psel && penable;
  assign apb_done   = psel && penable && pready;

  // Reset holds every port
  a_reset_holds_ports :
  assert property (disable iff (1'b0) !rst_n |=> !alloc_valid && !enq_ready && egr_valid == '0 && !init_done);

  // Control outputs known
  a_outputs_known :
  assert property (!$isunknown({alloc_valid, enq_ready, egr_valid, init_done, irq}));
  a_pfc_known :
  assert property (!$isunknown({pfc_xoff, pfc_send, pfc_quanta}));

  // Nothing moves before initialisation
  a_no_alloc_before_init :
  assert property (!init_done |-> !alloc_valid);
  a_no_enq_before_init :
  assert property (!init_done |-> !enq_ready);
  a_no_egress_before_init :
  assert property (!init_done |-> egr_valid == '0);
  a_init_done_held :
  assert property (init_done |=> init_done);

  // Allocation handshake
  a_alloc_valid_held :
  assert property (alloc_valid && !alloc_ready |=> alloc_valid);
  a_alloc_cell_stable :
  assert property (alloc_valid && !alloc_ready |=> $stable(alloc_cell));
  a_alloc_cell_known :
  assert property (alloc_valid |-> !$isunknown(alloc_cell));
  a_alloc_ready_known :
  assert property (!$isunknown(alloc_ready));

  // Enqueue handshake, the testbench side. Before init_done the source may
  // withdraw a beat, because none is taken then.
  a_enq_valid_known :
  assert property (!$isunknown(enq_valid));
  a_enq_valid_held :
  assert property (init_done && enq_valid && !enq_ready |=> enq_valid);
  a_enq_beat_stable :
  assert property (init_done && enq_valid && !enq_ready |=> $stable(
      {
        enq_cell,
        enq_sop,
        enq_eop,
        enq_len,
        enq_src_port,
        enq_pri,
        enq_tc,
        enq_port_mask,
        enq_ect,
        enq_discard
      }
  ));
  a_enq_beat_known :
  assert property (enq_valid |-> !$isunknown(
      {
        enq_cell,
        enq_sop,
        enq_eop,
        enq_len,
        enq_src_port,
        enq_pri,
        enq_tc,
        enq_port_mask,
        enq_ect,
        enq_discard
      }
  ));

  // Read addresses, one port per cycle
  a_egress_one_hot :
  assert property ($onehot0(egr_valid));
  a_egress_known :
  assert property (egr_valid != '0 |-> !$isunknown(
      {egr_cell, egr_sop, egr_eop, egr_len, egr_tc, egr_ce, egr_tag}
  ));

  // Credits and releases, the testbench side
  a_credit_known :
  assert property (!$isunknown(egr_credit));
  a_release_known :
  assert property (!$isunknown(rel_valid) && (!rel_valid || !$isunknown({rel_cell, rel_tag})));

  // APB, the requester side
  a_apb_setup_then_access :
  assert property (psel && !penable |=> psel && penable);
  a_apb_setup_stable :
  assert property (psel && !penable |=> $stable({paddr, pwrite, pwdata, pstrb}));
  a_apb_wait_stable :
  assert property (apb_access && !pready |=> apb_access && $stable({paddr, pwrite, pwdata, pstrb}));
  a_apb_controls_known :
  assert property (!$isunknown(psel) && (!psel || !$isunknown({penable, pwrite, paddr})));

  // APB, the completer side: three wait states at most, for a counter's low word
  a_apb_ready_known :
  assert property (apb_access |-> !$isunknown(pready));
  a_apb_wait_bound :
  assert property (apb_access && !pready |-> ##[1:3] pready);
  a_apb_error_known :
  assert property (apb_done |-> !$isunknown(pslverr));
  a_apb_read_known :
  assert property (apb_done && !pwrite && !pslverr |-> !$isunknown(prdata));

endmodule
