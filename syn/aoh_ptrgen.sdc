# Pointer generator

# Clocks
set period 3215
create_clock -name tx_clk -period $period [get_ports clk]

# Port budgets
set in_max [expr {0.25 * $period}]
set in_min 20
set out_max [expr {0.25 * $period}]
set out_min 0

set_input_delay -max $in_max -clock tx_clk [all_inputs -no_clocks]
set_input_delay -min $in_min -clock tx_clk [all_inputs -no_clocks]
set_output_delay -max $out_max -clock tx_clk [all_outputs]
set_output_delay -min $out_min -clock tx_clk [all_outputs]

# Shared budgets of the ports with logic on both sides of a unit boundary,
# the same as in the layout constraints (syn/pnr/config.mk)
set half_max [expr {0.5 * $period}]
set_input_delay -max $half_max -clock tx_clk [get_ports {ca.ca* ca.rx_lost* es.j1*}]
