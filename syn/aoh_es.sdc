# Elastic stores: written in rx_clk, read in tx_clk

# Clocks
set period 3215
create_clock -name rx_clk -period $period [get_ports rx_clk]
create_clock -name tx_clk -period $period [get_ports tx_clk]

# Bound the paths between the clocks. The Gray pointers of the FIFOs reach
# their synchronizers within half a destination period, without the clock
# latencies, so their bits arrive less than half a period apart and the other
# half is left for the skew of the clock trees. The FIFO words arrive within
# one period, because a word is launched with its write pointer and is read at
# least two periods after the synchronizer first samples that pointer.
set gray_max [expr {0.5 * $period}]
set word_max $period
set_max_delay -ignore_clock_latency -from [get_clocks rx_clk] -to [get_clocks tx_clk] $word_max
set_max_delay -ignore_clock_latency -from [get_clocks tx_clk] -to [get_clocks rx_clk] $word_max
set_max_delay -ignore_clock_latency -from [get_clocks rx_clk] -to [get_cells g_quarter*.u_fifo.u_wgray_sync.meta*] $gray_max
set_max_delay -ignore_clock_latency -from [get_clocks tx_clk] -to [get_cells g_quarter*.u_fifo.u_rgray_sync.meta*] $gray_max

# Time no hold between the clocks. They are plesiochronous, so their edges
# meet at every phase. A pointer bit that changes while it is sampled is
# resolved by its synchronizer, and a word is held until it is read.
set_false_path -hold -from [get_clocks rx_clk] -to [get_clocks tx_clk]
set_false_path -hold -from [get_clocks tx_clk] -to [get_clocks rx_clk]

# Port budgets
set in_max [expr {0.25 * $period}]
set in_min 20
set out_max [expr {0.25 * $period}]
set out_min 0

set rx_in [get_ports {rx_xrst_n in.*}]
set tx_in [get_ports {tx_rst_n tx_xrst_n cfg_tx.* regs.req regs.we regs.addr* regs.wdata* rd.round* rd.read* rd.poll* rd.quiet* rd.center* rd.adjust* rd.delta*}]
set tx_out [get_ports {regs.ack regs.err regs.rdata* rd.data* rd.j1* rd.fill* rd.slip*}]

set_input_delay -max $in_max -clock rx_clk $rx_in
set_input_delay -min $in_min -clock rx_clk $rx_in
set_input_delay -max $in_max -clock tx_clk $tx_in
set_input_delay -min $in_min -clock tx_clk $tx_in
set_output_delay -max $out_max -clock tx_clk $tx_out
set_output_delay -min $out_min -clock tx_clk $tx_out

# Shared budgets of the ports with logic on both sides of a unit boundary,
# the same as in the layout constraints (syn/pnr/config.mk)
set half_max [expr {0.5 * $period}]
set_output_delay -max $half_max -clock tx_clk [get_ports rd.j1*]
