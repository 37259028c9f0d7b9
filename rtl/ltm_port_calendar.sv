// Port calendar and egress credits.
// A slot counter walks the ports of the breakout mode, one port per cycle, and
// takes up a new mode only when it wraps, so a sequence is never cut short.
// Each port keeps the number of cells outstanding at its egress FIFO and offers
// a cell only while that number is below the programmed depth. The drained
// status combines the idle reports of the other units with zero outstanding.
module ltm_port_calendar
  import ltm_pkg::*;
#(
    parameter int unsigned HALF = 0
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic           [NUM_PORTS-1:0] egr_credit,
          ltm_slot_if.cal                 slot,
          ltm_port_if.cal                 port,
          ltm_cfg_if.cal                  cfg
);

  // Ports of this half: h, h + 2, h + 4 and h + 6 in the two-lane build
  function automatic logic [NUM_PORTS-1:0] half_ports();
    logic [NUM_PORTS-1:0] ports;
    ports = '0;
    for (int unsigned i = 0; i < HALF_PORTS; i++) begin
      ports[half_port(HALF, i)] = 1'b1;
    end
    return ports;
  endfunction

  // Last port of the sequence. A half of the two-lane build runs the one-lane 2x100G
  // sequence in 4x100G and the 4x50G sequence in 8x50G over its own ports.
  function automatic port_t last_port(input breakout_e mode);
    int unsigned count;
    count = HALF_PORTS;
    if (LANES == 1 && mode == MODE_2X100G) count = 2;
    if (LANES == 1 && mode == MODE_4X50G) count = 4;
    if (LANES > 1 && mode == MODE_4X100G) count = 2;
    return half_port(HALF, count - 1);
  endfunction

  localparam logic [NUM_PORTS-1:0] OWN_PORTS = half_ports();

  breakout_e active_mode;

  // Credit state of this half's ports, by local index (port number divided by HALVES)
  logic [CREDIT_W-1:0] outstanding[HALF_PORTS];
  logic [HALF_PORTS-1:0] emit_hit;
  logic [HALF_PORTS-1:0] credit_take;
  logic [NUM_PORTS-1:0] idle_now;
  logic [NUM_PORTS-1:0] idle_last;

  // Slot sequence, starting at the first port of the half once init_done is up
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_mode     <= RESET_MODE;
      slot.slot_valid <= 1'b0;
      slot.slot_port  <= half_port(HALF, 0);
    end else if (!cfg.init_done) begin
      active_mode     <= cfg.mode;
      slot.slot_valid <= 1'b0;
      slot.slot_port  <= half_port(HALF, 0);
    end else begin
      slot.slot_valid <= 1'b1;
      if (!slot.slot_valid || slot.slot_port == last_port(active_mode)) begin
        active_mode    <= cfg.mode;
        slot.slot_port <= half_port(HALF, 0);
      end else begin
        slot.slot_port <= slot.slot_port + port_t'(HALVES);
      end
    end
  end

  // Port state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port.up <= '0;
    end else begin
      port.up <= cfg.port_enable & ports_of_mode(active_mode) & OWN_PORTS;
    end
  end

  // Credit events
  always_comb begin
    for (int unsigned p = 0; p < HALF_PORTS; p++) begin
      port_t number;
      number = half_port(HALF, p);
      emit_hit[p] = slot.emit_valid && slot.emit_port == number;
      credit_take[p] = egr_credit[number] && cfg.init_done && (outstanding[p] != '0 || emit_hit[p]);
    end
  end

  // Outstanding cells per port, cleared by rst_n only
  // The other half's bits of the outputs keep their reset value.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned p = 0; p < HALF_PORTS; p++) begin
        outstanding[p] <= '0;
      end
      slot.credit_ok   <= '0;
      cfg.credit_over  <= '0;
      cfg.credit_early <= '0;
    end else begin
      for (int unsigned p = 0; p < HALF_PORTS; p++) begin
        port_t number;
        logic [CREDIT_W-1:0] next_count;
        number = half_port(HALF, p);
        next_count = outstanding[p] + CREDIT_W'(emit_hit[p]) - CREDIT_W'(credit_take[p]);
        outstanding[p] <= next_count;
        slot.credit_ok[number] <= next_count < cfg.credit_depth[number];
        cfg.credit_over[number] <= egr_credit[number] && cfg.init_done && !credit_take[p];
        cfg.credit_early[number] <= egr_credit[number] && !cfg.init_done;
      end
    end
  end

  // Drained status
  // We ask for two idle cycles in a row, because an idle report may be one cycle
  // late and a packet handed from one unit to the next could look idle for a cycle.
  always_comb begin
    idle_now = '0;
    for (int unsigned p = 0; p < HALF_PORTS; p++) begin
      port_t number;
      number = half_port(HALF, p);
      idle_now[number] = port.adm_idle[number] && port.queues_empty[number]
                         && port.sched_idle[number] && port.deq_idle[number]
                         && port.repl_idle[number] && outstanding[p] == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_last   <= '0;
      cfg.drained <= '0;
    end else begin
      idle_last   <= idle_now;
      cfg.drained <= idle_now & idle_last;
    end
  end

endmodule
