// Port calendar and egress credits.
// A slot counter walks the ports of the breakout mode, one port per cycle, and
// takes up a new mode only when it wraps, so a sequence is never cut short.
// Each port keeps the number of cells outstanding at its egress FIFO and offers
// a cell only while that number is below the programmed depth. The drained
// status combines the idle reports of the other units with zero outstanding.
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

  function automatic port_t last_port(input breakout_e mode);
    case (mode)
      MODE_2X100G: return port_t'(1);
      MODE_4X50G:  return port_t'(3);
      MODE_8X25G:  return port_t'(NUM_PORTS - 1);
      default:     return port_t'(NUM_PORTS - 1);
    endcase
  endfunction

  breakout_e active_mode;

  logic [CREDIT_W-1:0] outstanding[NUM_PORTS];
  logic [NUM_PORTS-1:0] emit_hit;
  logic [NUM_PORTS-1:0] credit_take;
  logic [NUM_PORTS-1:0] idle_now;
  logic [NUM_PORTS-1:0] idle_last;

  // Slot sequence, starting at port 0 once init_done is up
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_mode     <= RESET_MODE;
      slot.slot_valid <= 1'b0;
      slot.slot_port  <= '0;
    end else if (!cfg.init_done) begin
      active_mode     <= cfg.mode;
      slot.slot_valid <= 1'b0;
      slot.slot_port  <= '0;
    end else begin
      slot.slot_valid <= 1'b1;
      if (!slot.slot_valid || slot.slot_port == last_port(active_mode)) begin
        active_mode    <= cfg.mode;
        slot.slot_port <= '0;
      end else begin
        slot.slot_port <= slot.slot_port + 1'b1;
      end
    end
  end

  // Port state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port.up <= '0;
    end else begin
      port.up <= cfg.port_enable & ports_of_mode(active_mode);
    end
  end

  // Credit events
  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      emit_hit[p] = slot.emit_valid && slot.emit_port == port_t'(p);
      credit_take[p] = egr_credit[p] && cfg.init_done && (outstanding[p] != '0 || emit_hit[p]);
    end
  end

  // Outstanding cells per port, cleared by rst_n only
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        outstanding[p] <= '0;
      end
      slot.credit_ok   <= '0;
      cfg.credit_over  <= '0;
      cfg.credit_early <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        logic [CREDIT_W-1:0] next_count;
        next_count = outstanding[p] + CREDIT_W'(emit_hit[p]) - CREDIT_W'(credit_take[p]);
        outstanding[p] <= next_count;
        slot.credit_ok[p] <= next_count < cfg.credit_depth[p];
        cfg.credit_over[p] <= egr_credit[p] && cfg.init_done && !credit_take[p];
        cfg.credit_early[p] <= egr_credit[p] && !cfg.init_done;
      end
    end
  end

  // Drained status
  // We ask for two idle cycles in a row, because an idle report may be one cycle
  // late and a packet handed from one unit to the next could look idle for a cycle.
  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      idle_now[p] = port.adm_idle[p] && port.queues_empty[p] && port.sched_idle[p]
                    && port.deq_idle[p] && port.repl_idle[p] && outstanding[p] == '0;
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
