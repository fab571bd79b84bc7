# Low-order processor

# Clocks
set period 3215
create_clock -name rx_clk -period $period [get_ports rx_clk]
create_clock -name tx_clk -period $period [get_ports tx_clk]

# Port budgets
set in_max [expr {0.25 * $period}]
set in_min 20
set out_max [expr {0.25 * $period}]
set out_min 0

set rx_in [get_ports {rx_rst_n cfg_rx.* regs.req regs.we regs.addr* regs.wdata* in.* h4.*}]
set rx_out [get_ports {regs.ack regs.err regs.rdata* drop.* vt_evt.*}]
set tx_in [get_ports {tx_rst_n cfg_tx.* regs_tx.req regs_tx.we regs_tx.addr* regs_tx.wdata* add.pre_tag* add.pre_spe* add.pre_j1* add.add_data* vt_ca.ca* vt_ca.rei}]
set tx_out [get_ports {regs_tx.ack regs_tx.err regs_tx.rdata* add.req_own* add.req_spe* add.req_v5* add.own* add.data* vt_ca.req vt_ca.vt* vt_ca.take}]

set_input_delay -max $in_max -clock rx_clk $rx_in
set_input_delay -min $in_min -clock rx_clk $rx_in
set_output_delay -max $out_max -clock rx_clk $rx_out
set_output_delay -min $out_min -clock rx_clk $rx_out
set_input_delay -max $in_max -clock tx_clk $tx_in
set_input_delay -min $in_min -clock tx_clk $tx_in
set_output_delay -max $out_max -clock tx_clk $tx_out
set_output_delay -min $out_min -clock tx_clk $tx_out

# Shared budgets of the ports with logic on both sides of a unit boundary,
# the same as in the layout constraints (syn/pnr/config.mk)
set half_max [expr {0.5 * $period}]
set_input_delay -max $half_max -clock tx_clk [get_ports vt_ca.ca*]
