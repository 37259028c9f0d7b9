// Port rules of the top, on both sides of every handshake
module ltm_top_check
  import ltm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic  [LANES-1:0] alloc_valid,
    input logic  [LANES-1:0] alloc_ready,
    input cell_t [LANES-1:0] alloc_cell,

    input logic  [LANES-1:0]                enq_valid,
    input logic  [LANES-1:0]                enq_ready,
    input cell_t [LANES-1:0]                enq_cell,
    input logic  [LANES-1:0]                enq_sop,
    input logic  [LANES-1:0]                enq_eop,
    input logic  [LANES-1:0][    LEN_W-1:0] enq_len,
    input logic  [LANES-1:0][   PORT_W-1:0] enq_src_port,
    input logic  [LANES-1:0][    PRI_W-1:0] enq_pri,
    input logic  [LANES-1:0][  CLASS_W-1:0] enq_tc,
    input logic  [LANES-1:0][NUM_PORTS-1:0] enq_port_mask,
    input logic  [LANES-1:0]                enq_ect,
    input logic  [LANES-1:0]                enq_discard,

    input logic  [NUM_PORTS-1:0]              egr_valid,
    input cell_t [   HALVES-1:0]              egr_cell,
    input logic  [   HALVES-1:0]              egr_sop,
    input logic  [   HALVES-1:0]              egr_eop,
    input logic  [   HALVES-1:0][  LEN_W-1:0] egr_len,
    input logic  [   HALVES-1:0][CLASS_W-1:0] egr_tc,
    input logic  [   HALVES-1:0]              egr_ce,
    input logic  [   HALVES-1:0][  TAG_W-1:0] egr_tag,
    input logic  [NUM_PORTS-1:0]              egr_credit,

    input logic  [LANES-1:0]            rel_valid,
    input cell_t [LANES-1:0]            rel_cell,
    input logic  [LANES-1:0][TAG_W-1:0] rel_tag,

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
  assert property (disable iff (1'b0) !rst_n |=> alloc_valid == '0 && enq_ready == '0
                   && egr_valid == '0 && !init_done);

  // Control outputs known
  a_outputs_known :
  assert property (!$isunknown({alloc_valid, enq_ready, egr_valid, init_done, irq}));
  a_pfc_known :
  assert property (!$isunknown({pfc_xoff, pfc_send, pfc_quanta}));

  // Nothing moves before initialisation
  a_no_alloc_before_init :
  assert property (!init_done |-> alloc_valid == '0);
  a_no_enq_before_init :
  assert property (!init_done |-> enq_ready == '0);
  a_no_egress_before_init :
  assert property (!init_done |-> egr_valid == '0);
  a_init_done_held :
  assert property (init_done |=> init_done);

  // Allocation and enqueue handshakes of each lane. Before init_done the source may
  // withdraw a beat, because none is taken then.
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    a_alloc_valid_held :
    assert property (alloc_valid[l] && !alloc_ready[l] |=> alloc_valid[l]);
    a_alloc_cell_stable :
    assert property (alloc_valid[l] && !alloc_ready[l] |=> $stable(alloc_cell[l]));
    a_alloc_cell_known :
    assert property (alloc_valid[l] |-> !$isunknown(alloc_cell[l]));
    a_alloc_ready_known :
    assert property (!$isunknown(alloc_ready[l]));

    a_enq_valid_known :
    assert property (!$isunknown(enq_valid[l]));
    a_enq_valid_held :
    assert property (init_done && enq_valid[l] && !enq_ready[l] |=> enq_valid[l]);
    a_enq_beat_stable :
    assert property (init_done && enq_valid[l] && !enq_ready[l] |=> $stable(
        {
          enq_cell[l],
          enq_sop[l],
          enq_eop[l],
          enq_len[l],
          enq_src_port[l],
          enq_pri[l],
          enq_tc[l],
          enq_port_mask[l],
          enq_ect[l],
          enq_discard[l]
        }
    ));
    a_enq_beat_known :
    assert property (enq_valid[l] |-> !$isunknown(
        {
          enq_cell[l],
          enq_sop[l],
          enq_eop[l],
          enq_len[l],
          enq_src_port[l],
          enq_pri[l],
          enq_tc[l],
          enq_port_mask[l],
          enq_ect[l],
          enq_discard[l]
        }
    ));
  end

  // Both lanes of admission advance together, so their ready bits never differ
  if (LANES > 1) begin : g_lanes
    a_enq_ready_equal :
    assert property (enq_ready == '0 || enq_ready == '1);
  end

  // Read addresses, at most one port of each half per cycle. Port p belongs to half
  // p mod HALVES.
  for (genvar h = 0; h < HALVES; h++) begin : g_half
    logic [NUM_PORTS-1:0] half_ports;

    always_comb begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        half_ports[p] = p % HALVES == h;
      end
    end

    a_egress_one_hot :
    assert property ($onehot0(egr_valid & half_ports));
    a_egress_known :
    assert property ((egr_valid & half_ports) != '0 |-> !$isunknown(
        {egr_cell[h], egr_sop[h], egr_eop[h], egr_len[h], egr_tc[h], egr_ce[h], egr_tag[h]}
    ));
  end

  // Credits and releases, the testbench side
  a_credit_known :
  assert property (!$isunknown(egr_credit));
  a_release_known :
  assert property (!$isunknown(rel_valid));

  for (genvar l = 0; l < LANES; l++) begin : g_release
    a_release_fields_known :
    assert property (rel_valid[l] |-> !$isunknown({rel_cell[l], rel_tag[l]}));
  end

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
