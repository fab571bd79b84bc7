# Registers, register bridge and port configuration

# Clocks
set period 3215
create_clock -name rx_clk -period $period [get_ports rx_clk]
create_clock -name tx_clk -period $period [get_ports tx_clk]

# Bound the paths between the clocks. The request and answer flags of the
# register bridge reach their synchronizers within half a destination period,
# without the clock latencies, as every bit that enters a synchronizer does.
# The request and answer words, which also carry the receive configuration,
# arrive within one period, because a word is launched with its flag and is
# taken at least two periods after the synchronizer first samples that flag.
set gray_max [expr {0.5 * $period}]
set word_max $period
set_max_delay -ignore_clock_latency -from [get_clocks rx_clk] -to [get_clocks tx_clk] $word_max
set_max_delay -ignore_clock_latency -from [get_clocks tx_clk] -to [get_clocks rx_clk] $word_max
set_max_delay -ignore_clock_latency -from [get_clocks rx_clk] -to [get_cells u_ack_sync.meta*] $gray_max
set_max_delay -ignore_clock_latency -from [get_clocks tx_clk] -to [get_cells u_rx.u_req_sync.meta*] $gray_max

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

set rx_regions {reg_rxfrm reg_rxline reg_hoptr reg_hopoh reg_hopoh_exp reg_hopoh_acc reg_bermon reg_lo}
set tx_regions {reg_alarm reg_es reg_ptrgen reg_txoh reg_txoh_trace reg_xc reg_lo_tx}
set rx_in_names {rx_rst_n rx_xrst_n rx_frame_start*}
set rx_out_names {cfg_rx.*}
set tx_in_names {tx_rst_n tx_xrst_n rx_busy_tx line_mode tx_frame_start s_axi_awaddr* s_axi_awprot* s_axi_awvalid s_axi_wdata* s_axi_wstrb* s_axi_wvalid s_axi_bready s_axi_araddr* s_axi_arprot* s_axi_arvalid s_axi_rready}
set tx_out_names {cfg_tx.* s_axi_awready s_axi_wready s_axi_bresp* s_axi_bvalid s_axi_arready s_axi_rdata* s_axi_rresp* s_axi_rvalid}
foreach region $rx_regions {
  lappend rx_in_names $region.ack $region.err $region.rdata*
  lappend rx_out_names $region.req $region.we $region.addr* $region.wdata*
}
foreach region $tx_regions {
  lappend tx_in_names $region.ack $region.err $region.rdata*
  lappend tx_out_names $region.req $region.we $region.addr* $region.wdata*
}

set_input_delay -max $in_max -clock rx_clk [get_ports $rx_in_names]
set_input_delay -min $in_min -clock rx_clk [get_ports $rx_in_names]
set_output_delay -max $out_max -clock rx_clk [get_ports $rx_out_names]
set_output_delay -min $out_min -clock rx_clk [get_ports $rx_out_names]
set_input_delay -max $in_max -clock tx_clk [get_ports $tx_in_names]
set_input_delay -min $in_min -clock tx_clk [get_ports $tx_in_names]
set_output_delay -max $out_max -clock tx_clk [get_ports $tx_out_names]
set_output_delay -min $out_min -clock tx_clk [get_ports $tx_out_names]

# Shared budgets of the ports with logic on both sides of a unit boundary,
# the same as in the layout constraints (syn/pnr/config.mk)
set light_max [expr {0.75 * $period}]
set tx_requests {}
foreach region $tx_regions {
  lappend tx_requests $region.req
}
set_output_delay -max $light_max -clock tx_clk [get_ports $tx_requests]
set_input_delay -max $light_max -clock tx_clk [get_ports reg_txoh_trace.rdata*]

# The one-second strobe is asynchronous and enters through a two-flop synchronizer
set_input_delay -max $in_max -clock tx_clk [get_ports pm_strobe]
set_input_delay -min $in_min -clock tx_clk [get_ports pm_strobe]
set_false_path -from [get_ports pm_strobe]

# The line-mode strap is read in both clocks
set_input_delay -max $in_max -clock rx_clk -add_delay [get_ports line_mode]
set_input_delay -min $in_min -clock rx_clk -add_delay [get_ports line_mode]
