// APB slave rules and register invariants of the configuration block
module ltm_csr_check
  import ltm_pkg::*;
#(
    parameter int unsigned INT_W = 11
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         psel,
    input logic                         penable,
    input logic                         pwrite,
    input logic      [  APB_ADDR_W-1:0] paddr,
    input logic      [  APB_DATA_W-1:0] pwdata,
    input logic      [APB_DATA_W/8-1:0] pstrb,
    input logic      [             2:0] pprot,
    input logic      [  APB_DATA_W-1:0] prdata,
    input logic                         pready,
    input logic                         pslverr,
    input logic                         irq,
    input breakout_e                    mode,
    input logic      [   NUM_PORTS-1:0] port_enable,
    input logic      [   QUANTUM_W-1:0] quantum,
    input logic      [    CREDIT_W-1:0] credit_depth[ NUM_PORTS],
    input logic      [    WEIGHT_W-1:0] weight_m1   [NUM_QUEUES],
    input logic      [       INT_W-1:0] int_enable,
    input logic      [       INT_W-1:0] int_status,
    input logic                         flush_valid,
    input logic      [   NUM_PORTS-1:0] drained
);
  localparam int unsigned MODE_W = unsigned'($bits(breakout_e));

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic setup;
  logic waiting;
  logic done;
  logic refused;

  assign setup = psel && !penable;
  assign waiting = psel && penable && !pready;
  assign done = psel && penable && pready;
  assign refused = done && pslverr;

  logic [APB_ADDR_W+APB_DATA_W+APB_DATA_W/8+3:0] request;
  logic [NUM_PORTS*CREDIT_W-1:0] depths;
  logic [NUM_QUEUES*WEIGHT_W-1:0] weights;
  logic [MODE_W+NUM_PORTS+QUANTUM_W+INT_W+NUM_PORTS*CREDIT_W+NUM_QUEUES*WEIGHT_W-1:0] settings;

  assign request = {paddr, pwrite, pwdata, pstrb, pprot};
  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) depths[p*CREDIT_W+:CREDIT_W] = credit_depth[p];
    for (int unsigned q = 0; q < NUM_QUEUES; q++) weights[q*WEIGHT_W+:WEIGHT_W] = weight_m1[q];
  end

  assign settings = {mode, port_enable, quantum, int_enable, depths, weights};

  // Ports inside the old or the new mode across a mode change
  breakout_e                 last_mode;
  logic                      mode_changed;
  logic      [NUM_PORTS-1:0] changed_ports;

  always_ff @(posedge clk) begin
    last_mode <= mode;
  end

  assign mode_changed  = mode != last_mode;
  assign changed_ports = ports_of_mode(mode) | ports_of_mode(last_mode);

  // Slave side
  a_ready_in_access :
  assert property (pready |-> psel && penable);
  a_error_with_ready :
  assert property (pslverr |-> pready);
  a_one_wait_state :
  assert property (waiting |=> pready);
  a_outputs_known :
  assert property (!$isunknown({pready, pslverr, irq}));
  a_read_data_known :
  assert property (done && !pwrite |-> !$isunknown(prdata));

  // Requester side
  a_access_after_setup :
  assert property (setup |=> psel && penable);
  a_setup_stable :
  assert property (setup |=> $stable(request));
  a_wait_stable :
  assert property (waiting |=> psel && $stable(request));
  a_enable_dropped :
  assert property (done |=> !penable);

  // Register invariants
  a_mode_legal :
  assert property (ports_of_mode(mode) != '0);
  a_quantum_floor :
  assert property (quantum >= QUANTUM_W'(MIN_QUANTUM));
  a_flush_pulse :
  assert property (flush_valid |=> !flush_valid);
  a_irq_follows :
  assert property (1'b1 |=> irq == $past(|(int_status & int_enable)));

  // A refused write changes nothing
  a_refused_keeps :
  assert property (refused |=> $stable(settings) && !flush_valid);

  // Mode changes and port enables need drained ports, sampled in the setup phase
  a_mode_drained :
  assert property (mode_changed && $past(rst_n) |-> (changed_ports & ~$past(drained, 2)) == '0);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_credit_depth_nonzero :
    assert property (credit_depth[p] != '0);
    a_enable_drained :
    assert property ($rose(port_enable[p]) |-> $past(drained[p], 2));
  end

endmodule
