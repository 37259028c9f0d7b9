// Checker bound into ltm_port_calendar
module ltm_port_calendar_check
  import ltm_pkg::*;
#(
    parameter int unsigned HALF = 0
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       init_done,
    input breakout_e                  active_mode,
    input logic      [ NUM_PORTS-1:0] port_enable,
    input logic                       slot_valid,
    input port_t                      slot_port,
    input logic      [ NUM_PORTS-1:0] credit_ok,
    input logic                       emit_valid,
    input port_t                      emit_port,
    input logic      [ NUM_PORTS-1:0] egr_credit,
    input logic      [HALF_PORTS-1:0] credit_take,
    input logic      [  CREDIT_W-1:0] outstanding[HALF_PORTS],
    input logic      [ NUM_PORTS-1:0] up,
    input logic      [ NUM_PORTS-1:0] drained
);
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Ports of this half, and the last one of the half's sequence
  localparam port_t FIRST_PORT = port_t'(HALF);

  function automatic logic own_port(input port_t port);
    return HALVES == 1 || 32'(port) % HALVES == HALF;
  endfunction

  function automatic port_t last_port(input breakout_e mode);
    if (HALVES == 1) begin
      case (mode)
        MODE_2X100G: return port_t'(1);
        MODE_4X50G:  return port_t'(3);
        MODE_8X25G:  return port_t'(NUM_PORTS - 1);
        default:     return port_t'(NUM_PORTS - 1);
      endcase
    end
    return mode == MODE_4X100G ? port_t'(2 + HALF) : port_t'(6 + HALF);
  endfunction

  function automatic logic [NUM_PORTS-1:0] own_ports();
    logic [NUM_PORTS-1:0] ports;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      ports[p] = own_port(port_t'(p));
    end
    return ports;
  endfunction

  // Values of the previous cycle
  logic                      rst_n_last;
  logic                      slot_valid_last;
  port_t                     slot_port_last;
  port_t                     wrap_port_last;
  breakout_e                 mode_last;
  logic      [NUM_PORTS-1:0] up_expect;

  always_ff @(posedge clk) begin
    rst_n_last      <= rst_n;
    slot_valid_last <= slot_valid;
    slot_port_last  <= slot_port;
    wrap_port_last  <= last_port(active_mode);
    mode_last       <= active_mode;
    up_expect       <= port_enable & ports_of_mode(active_mode) & own_ports();
  end

  // Slot sequence
  a_slot_known :
  assert property (!$isunknown({slot_valid, slot_port}));
  a_no_slot_before_init :
  assert property (!init_done |=> !slot_valid);
  a_slot_in_mode :
  assert property (slot_valid |-> slot_port <= last_port(active_mode));
  a_slot_own_half :
  assert property (slot_valid |-> own_port(slot_port));
  a_slot_first :
  assert property (slot_valid && !slot_valid_last |-> slot_port == FIRST_PORT);
  a_slot_step :
  assert property (slot_valid && slot_valid_last && slot_port_last != wrap_port_last
                   |-> slot_port == slot_port_last + port_t'(HALVES) && active_mode == mode_last);
  a_slot_wrap :
  assert property (slot_valid && slot_valid_last && slot_port_last == wrap_port_last
                   |-> slot_port == FIRST_PORT);

  // Emission only in an own slot with credit
  a_emit_in_slot :
  assert property (emit_valid |-> slot_valid && slot_port == emit_port && credit_ok[emit_port]);

  // Port state follows enable and mode
  a_up :
  assert property (rst_n_last |-> up == up_expect);

  // The other half's ports are left alone
  a_other_half_quiet :
  assert property (((credit_ok | up | drained) & ~own_ports()) == '0);

  for (genvar i = 0; i < HALF_PORTS; i++) begin : g_port
    localparam port_t p = port_t'(i * HALVES + HALF);
    logic [CREDIT_W-1:0] count;
    logic [CREDIT_W-1:0] count_expect;
    logic                take_last;
    logic [CREDIT_W-1:0] count_last;

    assign count = outstanding[i];

    always_ff @(posedge clk) begin
      take_last <= credit_take[i];
      count_last <= count;
      count_expect <= count + CREDIT_W'(emit_valid && emit_port == p) - CREDIT_W'(credit_take[i]);
    end

    a_count_step :
    assert property (rst_n_last |-> count == count_expect);
    a_take_needs_init :
    assert property (credit_take[i] |-> egr_credit[p] && init_done);
    a_no_underflow :
    assert property (take_last |-> count != '1);
    a_drained_zero :
    assert property (rst_n_last && drained[p] |-> count_last == '0);
  end
endmodule
