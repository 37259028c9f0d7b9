# Admission alone, for timing its deciding stage. Times are in ps.

set clk_period 2604

create_clock -name clk -period $clk_period [get_ports clk]

# The enqueue beat and enq_ready keep the budgets of the whole block's constraints. Every
# other port faces a neighbouring unit, and we give each side half of the period so that the
# flop-to-flop paths inside admission decide the result.
set enq_in [get_ports {enq_*}]
set_input_delay -max 1302 -clock clk [remove_from_collection [all_inputs -no_clocks] $enq_in]
set_input_delay -max 900 -clock clk $enq_in
set_input_delay -max 500 -clock clk [get_ports rst_n]
set_input_delay -min 20 -clock clk [all_inputs -no_clocks]

set_output_delay -max 1302 -clock clk [all_outputs]
set_output_delay -max 900 -clock clk [get_ports {enq_ready*}]
set_output_delay -min -20 -clock clk [all_outputs]
