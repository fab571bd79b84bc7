# Alora-OHP block

# Clocks
set period 3215
create_clock -name rx_clk -period $period [get_ports rx_clk]
create_clock -name tx_clk -period $period [get_ports tx_clk]

# Bound the paths between the clocks. Every bit that enters a two-flop
# synchronizer arrives within half a destination period, without the clock
# latencies. The bits of a Gray pointer of the elastic stores or the status
# channel FIFO, and the state and echo pairs of the reset crossing, then
# arrive less than half a period apart, and the other half is left for the
# skew of the clock trees. The FIFO words and the words of the register
# bridge arrive within one period, because a word is launched with its pointer
# or flag and is taken at least two periods after the synchronizer first
# samples it.
set gray_max [expr {0.5 * $period}]
set word_max $period
set_max_delay -ignore_clock_latency -from [get_clocks rx_clk] -to [get_clocks tx_clk] $word_max
set_max_delay -ignore_clock_latency -from [get_clocks tx_clk] -to [get_clocks rx_clk] $word_max

set tx_synchronizers [get_cells {u_es.g_quarter*.u_fifo.u_wgray_sync.meta* u_alarm.u_channel.u_wgray_sync.meta*
  u_csr.u_ack_sync.meta* u_rst_xing.u_half_b.u_state_sync.meta* u_rst_xing.u_half_b.u_echo_sync.meta*}]
set rx_synchronizers [get_cells {u_es.g_quarter*.u_fifo.u_rgray_sync.meta* u_alarm.u_channel.u_rgray_sync.meta*
  u_alarm.u_ca_enable_sync.meta* u_csr.u_rx.u_req_sync.meta* u_rst_xing.u_half_a.u_state_sync.meta*
  u_rst_xing.u_half_a.u_echo_sync.meta*}]
set_max_delay -ignore_clock_latency -from [get_clocks rx_clk] -to $tx_synchronizers $gray_max
set_max_delay -ignore_clock_latency -from [get_clocks tx_clk] -to $rx_synchronizers $gray_max

# Time no hold between the clocks. They are plesiochronous, so their edges
# meet at every phase. A bit that changes while it is sampled is resolved by
# its synchronizer, and a word is held until it is taken.
set_false_path -hold -from [get_clocks rx_clk] -to [get_clocks tx_clk]
set_false_path -hold -from [get_clocks tx_clk] -to [get_clocks rx_clk]

# Port budgets
set in_max [expr {0.25 * $period}]
set in_min 20
set out_max [expr {0.25 * $period}]
set out_min 0

set rx_in [get_ports {rx_rst_n rx_data* rx_los*}]
set rx_out [get_ports {drop_* rx_sdcc_* rx_ldcc_*}]
set tx_in [get_ports {tx_rst_n add_data* tx_sdcc_data* tx_sdcc_valid* tx_ldcc_data* tx_ldcc_valid* s_axi_awaddr* s_axi_awprot* s_axi_awvalid s_axi_wdata* s_axi_wstrb* s_axi_wvalid s_axi_bready s_axi_araddr* s_axi_arprot* s_axi_arvalid s_axi_rready}]
set tx_out [get_ports {tx_data* add_req_* add_tag* tx_sdcc_ready* tx_ldcc_ready* s_axi_awready s_axi_wready s_axi_bresp* s_axi_bvalid s_axi_arready s_axi_rdata* s_axi_rresp* s_axi_rvalid irq}]

set_input_delay -max $in_max -clock rx_clk $rx_in
set_input_delay -min $in_min -clock rx_clk $rx_in
set_output_delay -max $out_max -clock rx_clk $rx_out
set_output_delay -min $out_min -clock rx_clk $rx_out
set_input_delay -max $in_max -clock tx_clk $tx_in
set_input_delay -min $in_min -clock tx_clk $tx_in
set_output_delay -max $out_max -clock tx_clk $tx_out
set_output_delay -min $out_min -clock tx_clk $tx_out

# The line-mode strap is read in both clocks
set_input_delay -max $in_max -clock tx_clk [get_ports line_mode]
set_input_delay -min $in_min -clock tx_clk [get_ports line_mode]
set_input_delay -max $in_max -clock rx_clk -add_delay [get_ports line_mode]
set_input_delay -min $in_min -clock rx_clk -add_delay [get_ports line_mode]

# The one-second strobe is asynchronous and enters through two-flop synchronizers
set_input_delay -max $in_max -clock rx_clk [get_ports pm_strobe]
set_input_delay -min $in_min -clock rx_clk [get_ports pm_strobe]
set_false_path -from [get_ports pm_strobe]
