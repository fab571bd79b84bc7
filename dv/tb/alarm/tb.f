+incdir+dv/tb/alarm
+define+AOH_HAS_LO
rtl/aoh_pkg.sv
rtl/if/aoh_cfg_if.sv
rtl/if/aoh_reg_if.sv
rtl/if/aoh_line_status_if.sv
rtl/if/aoh_ptr_evt_if.sv
rtl/if/aoh_poh_evt_if.sv
rtl/if/aoh_rx_stream_if.sv
rtl/if/aoh_lo_drop_if.sv
rtl/if/aoh_tx_stream_if.sv
rtl/if/aoh_tx_ca_if.sv
rtl/if/aoh_sfsd_if.sv
rtl/if/aoh_vt_evt_if.sv
rtl/if/aoh_vt_ca_if.sv
rtl/common/aoh_sync.sv
rtl/common/aoh_rst_xing_half.sv
rtl/common/aoh_rst_xing.sv
rtl/common/aoh_afifo.sv
rtl/common/aoh_ram_1r1w.sv
rtl/common/aoh_clear_sweep.sv
rtl/alarm/aoh_alarm_pkg.sv
rtl/alarm/aoh_alarm_rx.sv
rtl/alarm/aoh_alarm_tx.sv
rtl/alarm/aoh_alarm_regs.sv
rtl/alarm/aoh_alarm_group.sv
rtl/alarm/aoh_alarm_vt_rx.sv
rtl/alarm/aoh_alarm_vt_tx.sv
rtl/alarm/aoh_alarm.sv
dv/checkers/aoh_afifo_chk.sv
dv/checkers/aoh_rst_xing_chk.sv
dv/checkers/aoh_alarm_chk.sv
dv/checkers/aoh_alarm_vt_chk.sv
dv/tb/alarm/tb_alarm.sv
