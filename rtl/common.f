rtl/aoh_pkg.sv
rtl/if/aoh_cfg_if.sv
rtl/if/aoh_rx_stream_if.sv
rtl/if/aoh_tx_stream_if.sv
rtl/if/aoh_ndf_if.sv
rtl/if/aoh_ptr_evt_if.sv
rtl/if/aoh_poh_evt_if.sv
rtl/if/aoh_reg_if.sv
rtl/if/aoh_line_status_if.sv
rtl/if/aoh_tx_ca_if.sv
rtl/if/aoh_es_rd_if.sv
rtl/if/aoh_sfsd_if.sv
rtl/if/aoh_h4_if.sv
rtl/if/aoh_vt_evt_if.sv
rtl/if/aoh_lo_drop_if.sv
rtl/if/aoh_lo_add_if.sv
rtl/if/aoh_vt_ca_if.sv
rtl/common/aoh_sync.sv
rtl/common/aoh_rst_xing_half.sv
rtl/common/aoh_rst_xing.sv
rtl/common/aoh_afifo.sv
rtl/common/aoh_ram_1p.sv
rtl/common/aoh_ram_1r1w.sv
rtl/common/aoh_reg_absent.sv
rtl/common/aoh_ptr_fsm.sv
rtl/common/aoh_trace_align.sv
rtl/common/aoh_trace_check.sv
rtl/common/aoh_trace_window.sv
rtl/common/aoh_trace_store.sv
rtl/common/aoh_clear_sweep.sv
rtl/common/aoh_reg_answer.sv
