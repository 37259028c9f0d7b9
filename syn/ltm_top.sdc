# Ludza-TM constraints, one 384 MHz core clock. Times are in ps, the unit of the ASAP7 libraries.

set clk_period 2604

create_clock -name clk -period $clk_period [get_ports clk]

# Port groups
set ingress_in [get_ports {alloc_ready enq_valid enq_cell* enq_sop enq_eop enq_len* enq_src_port* \
  enq_pri* enq_tc* enq_port_mask* enq_ect enq_discard}]
set egress_in [get_ports {egr_credit* rel_valid rel_cell* rel_tag*}]
set apb_in [get_ports {psel penable pwrite paddr* pwdata* pstrb* pprot*}]
set ingress_out [get_ports {alloc_valid alloc_cell* enq_ready}]
set egress_out [get_ports {egr_valid* egr_cell* egr_sop egr_eop egr_len* egr_tc* egr_ce egr_tag*}]
set mac_out [get_ports {pfc_xoff* pfc_send* pfc_quanta*}]
set apb_out [get_ports {prdata* pready pslverr}]
set status_out [get_ports {irq init_done}]

# Input delays, latest arrival
# The ingress pipeline forms alloc_ready and the enqueue beat in its own handshake logic
# behind its flops, so a third of the period is spent outside.
set_input_delay -max 900 -clock clk $ingress_in
# Credits and releases leave flops of the egress FIFOs and cross the die.
set_input_delay -max 500 -clock clk $egress_in
# The MACs drive rx_pause from their quanta timers, and we register it before use.
set_input_delay -max 500 -clock clk [get_ports rx_pause*]
# The APB interconnect decodes psel and muxes the request in front of us.
set_input_delay -max 900 -clock clk $apb_in
# The reset synchronizer flop sits outside. Its tree to every register is counted inside.
set_input_delay -max 500 -clock clk [get_ports rst_n]

# Input delays, earliest arrival
# Every input leaves a flop on this clock, so the least it can take is a fast-corner
# clock-to-output delay with no wire.
set_input_delay -min 20 -clock clk [all_inputs -no_clocks]

# Output delays, time the receiver needs before the next edge
# The ingress pipeline steers its own handshake with alloc_valid and enq_ready, so these
# get the same third of the period as the returning ready and beat.
set_output_delay -max 900 -clock clk $ingress_out
# Read addresses cross the die to the packet SRAM's read crossbar, which registers them.
set_output_delay -max 500 -clock clk $egress_out
# The MACs register the pause request.
set_output_delay -max 500 -clock clk $mac_out
# prdata and pready pass the interconnect's read mux before the bridge's flop.
set_output_delay -max 900 -clock clk $apb_out
# The interrupt controller and the ingress side register the status outputs.
set_output_delay -max 500 -clock clk $status_out

# Output delays, hold of the receiver
# The receiving flop needs its hold time at the fast corner, with no wire to help.
set_output_delay -min -20 -clock clk [all_outputs]
